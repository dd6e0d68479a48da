import unittest

import numpy as np

import channel
import decoder
import nr_polar

A_RANGE = range(12, 141)

# the attempt timing of the previous schedule, kept to hold the new one against it
PREVIOUS_SETUP = 2
PREVIOUS_DRAIN = 2


def previous_step_cycles(schedule):
    # step cycle of every live leaf under the pair rule of the previous schedule: a step is absorbed
    # when it is the first step out of a node of stages 1 to 5, below the root, that is neither Rate-0
    # nor Rate-1, and the step into that node was not absorbed
    n = len(schedule)
    log_n = n.bit_length() - 1
    live = [(~np.asarray(schedule, dtype=bool)).astype(int)]
    for _ in range(log_n):
        live.append(live[-1][0::2] + live[-1][1::2])

    cycles = np.full(n, -1)
    elapsed = 0
    # no step enters the root
    pending = [(log_n, 0, True)]
    while pending:
        stage, index, absorbed = pending.pop()
        if not absorbed:
            elapsed += max(1, (1 << stage) // 64)
        if stage == 0:
            cycles[index] = elapsed
            continue

        pair_node = stage <= 5 and stage < log_n and live[stage][index] < 1 << stage
        children = [2 * index + side for side in (0, 1) if live[stage - 1][2 * index + side] > 0]
        for position in reversed(range(len(children))):
            take = pair_node and position == 0 and not absorbed
            pending.append((stage - 1, children[position], take))
    return cycles


class LengthRuleTest(unittest.TestCase):
    def test_new_length_never_exceeds_previous(self):
        codes = 0
        stops = 0
        for a in A_RANGE:
            for level in nr_polar.LEVELS:
                code = nr_polar.dci_code(a, level)
                if not code.valid:
                    continue
                codes += 1
                previous = PREVIOUS_SETUP + previous_step_cycles(code.schedule) + PREVIOUS_DRAIN
                for stop_bit in code.info:
                    new = decoder.attempt_length(code, stop_bit)
                    self.assertGreater(previous[stop_bit], PREVIOUS_SETUP + PREVIOUS_DRAIN)
                    self.assertLessEqual(new, previous[stop_bit], f"A = {a}, L = {level}, stop bit {stop_bit}")
                    stops += 1
                self.assertLessEqual(decoder.full_length(code), previous[code.info[-1]], f"A = {a}, L = {level}")
        self.assertEqual(codes, 129 * 5 - sum(1 for a in A_RANGE if a + 24 > 108))
        self.assertGreater(stops, codes * 36)

    def test_previous_rule_on_worked_examples(self):
        # the stage-3 node of the interface specification, section Steps, and the chain of one leaf
        mask = np.ones(16, dtype=bool)
        mask[[3, 5, 6, 7]] = False
        self.assertEqual(previous_step_cycles(mask)[[3, 5, 6, 7]].tolist(), [2, 4, 6, 7])
        mask = np.ones(512, dtype=bool)
        mask[0] = False
        self.assertEqual(previous_step_cycles(mask)[0], 4 + 2 + 1 + 1 + 2)
        self.assertEqual(previous_step_cycles(np.zeros(512, dtype=bool)).max(), 1032)


class ListLengthTest(unittest.TestCase):
    def test_list_length_follows_schedule_mask(self):
        # each code's own walk against the one shared by every code of its N and K
        shared = {}
        for a in A_RANGE:
            for level in nr_polar.LEVELS:
                code = nr_polar.dci_code(a, level)
                if not code.valid:
                    continue
                own = decoder.list_schedule_cycles(code.schedule)
                leaves = np.flatnonzero(~code.schedule)
                self.assertTrue((own[leaves] > 0).all())
                self.assertTrue((own[code.schedule] == -1).all())
                self.assertTrue((np.diff(own[leaves]) >= 1 + decoder.SELECT_CYCLES).all())
                self.assertFalse(code.schedule[code.info].any(), f"A = {a}, L = {level}")
                key = (code.n, code.k)
                if key in shared:
                    self.assertEqual(own.tolist(), shared[key].tolist(), f"A = {a}, L = {level}")
                shared[key] = own
                for stop_bit in code.info:
                    self.assertEqual(decoder.list_length(code, stop_bit), own[stop_bit] + 2)
                self.assertEqual(decoder.list_full_length(code), decoder.list_length(code, code.info[-1]))
                self.assertGreater(decoder.list_full_length(code), decoder.full_length(code))

    def test_levels_4_and_8_agree_at_512(self):
        compared = 0
        for a in A_RANGE:
            four = nr_polar.dci_code(a, 4)
            eight = nr_polar.dci_code(a, 8)
            self.assertEqual((four.n, eight.n), (512, 512))
            self.assertEqual(four.schedule.tolist(), eight.schedule.tolist())
            leaves = np.flatnonzero(~four.schedule)
            for stop_bit in leaves:
                self.assertEqual(decoder.list_length(four, stop_bit), decoder.list_length(eight, stop_bit))
                compared += 1
            self.assertEqual(decoder.list_full_length(four), decoder.list_full_length(eight))
            # a leaf of one level's information set may be frozen at the other
            self.assertTrue(set(four.info) | set(eight.info) <= set(leaves))
        self.assertGreater(compared, len(A_RANGE) * 36)

    def test_list_walk_on_worked_examples(self):
        # one live leaf at 511: steps into stages 8 and 7 take 4 and 2 cycles, stages 6 to 0 one each
        mask = np.ones(512, dtype=bool)
        mask[511] = False
        self.assertEqual(decoder.list_schedule_cycles(mask)[511], 4 + 2 + 7 + 2)

        # leaves 0 and 511: after leaf 0 every step runs 8 LLRs a cycle and the Rate-0 nodes are entered
        mask[0] = False
        cycles = decoder.list_schedule_cycles(mask)
        self.assertEqual(cycles[0], 4 + 2 + 7 + 2)
        climb = 1 + 1 + 1 + 1 + 2 + 4 + 8 + 16
        descend = 32 + (16 + 16) + (8 + 8) + (4 + 4) + (2 + 2) + 4 * (1 + 1)
        self.assertEqual(cycles[511], 15 + climb + descend + 2)

        # full list lengths at the smallest and largest K of N = 512
        self.assertEqual(decoder.list_full_length(nr_polar.dci_code(12, 8)), 325)
        self.assertEqual(decoder.list_full_length(nr_polar.dci_code(140, 16)), 955)

    def test_list_early_stop_at_splits(self):
        # the early stop ends a noise-only attempt at the first split whose unflagged paths all exceed
        # the bit index plus the offset, and changes no selection before it
        rng = np.random.default_rng(5)
        stopped = 0
        for a, level in ((40, 2), (64, 2), (64, 8), (12, 1)):
            code = nr_polar.dci_code(a, level)
            e_llr = rng.integers(-31, 32, size=(40, code.e))
            rntis = rng.integers(0, 1 << 16, size=(40, 8))
            alpha = decoder.rate_recover(code, e_llr, True)
            full = decoder.scl(code, alpha, rntis, [True] * 8, True, trace=True, stop_offset=decoder.LIST_STOP_OFF)
            early = decoder.scl(code, alpha, rntis, [True] * 8, True, trace=True)
            for row in range(40):
                expected = None
                for sel in full["selections"][row]:
                    if not sel["split"]:
                        continue
                    bound = sel["bit"] + decoder.LIST_STOP_RESET
                    if all(flag or pm > bound for pm, flag in zip(sel["pm"], sel["flag"])):
                        expected = sel["bit"]
                        break
                stop_bit = int(early["stop_bit"][row])
                self.assertIn(stop_bit, code.info)
                self.assertEqual(stop_bit, full["stop_bit"][row] if expected is None else expected)
                self.assertEqual(early["selections"][row], full["selections"][row][: len(early["selections"][row])])
                self.assertEqual(early["selections"][row][-1]["bit"], stop_bit)
                self.assertLessEqual(decoder.list_length(code, stop_bit), decoder.list_full_length(code))
                stopped += stop_bit < full["stop_bit"][row]
        self.assertGreater(stopped, 80)

    def test_list_early_stop_in_double_precision(self):
        # the double-precision decoder compares its metrics with the bound in LLR units
        code = nr_polar.dci_code(64, 2)
        rng = np.random.default_rng(6)
        e_llr = rng.integers(-31, 32, size=(200, code.e))
        rntis = rng.integers(0, 1 << 16, size=(200, 8))
        fixed = decoder.scl(code, decoder.rate_recover(code, e_llr, True), rntis, [True] * 8, True)
        double = decoder.scl(code, decoder.rate_recover(code, e_llr / 4.0, False), rntis, [True] * 8, False,
                             llr_scale=4.0)
        self.assertEqual(fixed["stop_bit"].tolist(), double["stop_bit"].tolist())

    def test_list_checks_keep_slots(self):
        # at CRC bits 8 to 23 every slot keeps its own hard decision and place, and the winner is the
        # unflagged slot with the smallest metric after the last one
        rng = np.random.default_rng(7)
        checks = 0
        unordered = 0
        for a, level, esn0_db in ((40, 8, -7.0), (64, 2, 1.5), (12, 4, -3.0), (24, 1, 2.0)):
            code = nr_polar.dci_code(a, level)
            payload = rng.integers(0, 2, (60, a)).astype(np.uint8)
            rntis = rng.integers(0, 1 << 16, size=(60, 8))
            bits = np.array([code.encode(payload[b], rntis[b, b % 8]) for b in range(60)])
            e_llr = channel.quantize(channel.transmit(bits, esn0_db, rng))
            result = decoder.scl(code, decoder.rate_recover(code, e_llr, True), rntis, [True] * 8, True, trace=True)
            check_bits = set(code.info[np.asarray(code.roles) - a >= nr_polar.CRC_PLAIN].tolist())
            self.assertEqual(int(code.info[-1]), max(check_bits))
            for row in range(60):
                before = None
                for sel in result["selections"][row]:
                    self.assertEqual(sel["check"], sel["bit"] in check_bits)
                    if sel["check"]:
                        checks += 1
                        live = len(sel["llr"])
                        self.assertEqual(sel["parent"], list(range(live)))
                        self.assertEqual(sel["bit_value"], [int(llr < 0) for llr in sel["llr"]])
                        if before is not None and before["bit"] == sel["bit"] - 1:
                            self.assertEqual(sel["pm"], before["pm"])
                            self.assertTrue(all(new >= old for new, old in zip(sel["flag"], before["flag"])))
                    before = sel
                last = result["selections"][row][-1]
                unordered += sorted(last["pm"]) != last["pm"]
                if result["found"][row]:
                    open_pms = [(pm, slot) for slot, (pm, flag) in enumerate(zip(last["pm"], last["flag"]))
                                if not flag]
                    self.assertEqual(result["winner"][row], min(open_pms)[1])
        self.assertGreater(checks, 1000)
        self.assertGreater(unordered, 0)

    def test_list_neighbour_rnti_not_found(self):
        # a DCI whose RNTI differs from the enabled one in its last bits only, over a clean channel
        code = nr_polar.dci_code(40, 8)
        rng = np.random.default_rng(8)
        payload = rng.integers(0, 2, (64, 40)).astype(np.uint8)
        enabled_rnti = rng.integers(0, 1 << 16, 64)
        for offset in (0, 1, 5):
            bits = np.array([code.encode(payload[b], int(enabled_rnti[b] ^ offset)) for b in range(64)])
            e_llr = channel.quantize(channel.transmit(bits, 0.0, rng))
            result = decoder.scl(code, decoder.rate_recover(code, e_llr, True), enabled_rnti[:, None], [True], True)
            self.assertEqual(int(np.count_nonzero(result["found"])), 64 if offset == 0 else 0, f"offset {offset}")


if __name__ == "__main__":
    unittest.main()
