import unittest

import numpy as np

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


if __name__ == "__main__":
    unittest.main()
