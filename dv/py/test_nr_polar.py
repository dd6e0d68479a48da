import contextlib
import io
import pathlib
import tempfile
import unittest

import numpy as np
from py3gpp.helper import generate_5g_ranking
from py3gpp.nrCRCEncode import nrCRCEncode
from py3gpp.nrPolarEncode import nrPolarEncode
from py3gpp.nrRateMatchPolar import nrRateMatchPolar
from py3gpp.nrSymbolModulate import nrSymbolModulate

import channel
import decoder
import gen_vectors
import nr_polar

SIZES = (12, 23, 24, 40, 64, 70, 71, 100, 140)


def valid_codes():
    for a in SIZES:
        for level in nr_polar.LEVELS:
            code = nr_polar.dci_code(a, level)
            if code.valid:
                yield code


def random_blocks(code, count, rng, rntis):
    payload = rng.integers(0, 2, (count, code.a)).astype(np.uint8)
    rnti_index = rng.integers(0, len(rntis), count)
    bits = np.array([code.encode(payload[b], rntis[rnti_index[b]]) for b in range(count)])
    return payload, rnti_index, bits


class ChainTest(unittest.TestCase):
    def test_code_parameters(self):
        for code in valid_codes():
            self.assertEqual(code.n, 128 * min(code.level, 4))
        self.assertFalse(nr_polar.dci_code(100, 1).valid)
        self.assertEqual(nr_polar.dci_code(23, 1).mode, "puncturing")
        self.assertEqual(nr_polar.dci_code(24, 1).mode, "shortening")
        self.assertEqual(nr_polar.dci_code(70, 2).mode, "puncturing")
        self.assertEqual(nr_polar.dci_code(71, 2).mode, "shortening")

    def test_crc_against_polynomial_division(self):
        rng = np.random.default_rng(2)
        columns = nr_polar.crc_columns()
        for _ in range(100):
            a = int(rng.integers(12, 141))
            payload = rng.integers(0, 2, a)
            rnti = int(rng.integers(0, 1 << 16))
            parity = nr_polar.crc_ones(a)
            for j in np.flatnonzero(payload):
                parity ^= columns[a + 23 - j]
            parity ^= int(f"{rnti:016b}"[::-1], 2) << 8
            crc = nr_polar.crc_attach(payload, rnti)[a:]
            self.assertEqual(sum(int(bit) << i for i, bit in enumerate(crc)), parity)

    def test_frozen_set_without_rate_matching_matches_py3gpp(self):
        for n in (128, 256, 512):
            for k in range(36, min(165, n), 8):
                frozen, _ = generate_5g_ranking(k, n)
                mask = nr_polar.frozen_mask(k, n, n)
                self.assertTrue(np.array_equal(np.flatnonzero(mask), frozen))

    def test_shortened_bits_are_zero(self):
        rng = np.random.default_rng(3)
        for code in valid_codes():
            if code.mode != "shortening":
                continue
            for _ in range(20):
                u = np.zeros(code.n, dtype=np.uint8)
                u[code.info] = rng.integers(0, 2, code.k)
                d = nr_polar.polar_transform(u)
                self.assertFalse(d[code.subblock[code.e :]].any())

    def test_puncturing_prefreezes_low_indices(self):
        for code in valid_codes():
            if code.mode != "puncturing":
                continue
            if 4 * code.e >= 3 * code.n:
                count = -(-(6 * code.n - 4 * code.e) // 8)
            else:
                count = -(-(9 * code.n - 4 * code.e) // 16)
            self.assertTrue(code.frozen[:count].all())
            self.assertTrue(code.frozen[code.subblock[: code.n - code.e]].all())
            self.assertEqual(np.count_nonzero(~code.frozen), code.k)

    def test_schedule_mask_is_inside_frozen_set(self):
        for code in valid_codes():
            self.assertFalse((code.schedule & ~code.frozen).any())

    def test_encoder_matches_py3gpp_at_n512_repetition(self):
        rng = np.random.default_rng(4)
        for a in SIZES:
            for level in (8, 16):
                code = nr_polar.dci_code(a, level)
                payload = rng.integers(0, 2, a)
                rnti = int(rng.integers(0, 1 << 16))
                c = nr_polar.crc_attach(payload, rnti)
                reference = nrCRCEncode(np.concatenate([np.ones(24, int), payload]), "24C", mask=rnti)[24:, 0]
                self.assertTrue(np.array_equal(c, reference))
                codeword = nrPolarEncode(c.astype(int), code.e, nmax=9, iil=True)
                matched = nrRateMatchPolar(codeword, code.k, code.e)
                self.assertTrue(np.array_equal(code.encode(payload, rnti), matched))

    def test_qpsk_matches_py3gpp(self):
        bits = np.random.default_rng(5).integers(0, 2, 64)
        self.assertTrue(np.allclose(channel.qpsk_modulate(bits), nrSymbolModulate(bits, "qpsk")))

    def test_quantizer_range(self):
        q = channel.quantize(np.array([-100.0, -8.0, -0.1, 0.0, 0.13, 7.75, 100.0]))
        self.assertEqual(q.tolist(), [-32, -32, 0, 0, 1, 31, 31])


class DecoderTest(unittest.TestCase):
    def test_noiseless_round_trip(self):
        rng = np.random.default_rng(6)
        rntis = rng.integers(0, 1 << 16, 8)
        enabled = np.ones(8, dtype=bool)
        for code in valid_codes():
            payload, rnti_index, bits = random_blocks(code, 20, rng, rntis)
            soft = 31 * (1 - 2 * bits.astype(np.int32))
            for fixed in (True, False):
                alpha = decoder.rate_recover(code, soft, fixed)
                result = decoder.sc_flip(code, alpha, rntis, enabled, 0, fixed)
                self.assertTrue(result["found"].all())
                self.assertTrue(np.array_equal(result["rnti_index"], rnti_index))
                self.assertTrue(np.array_equal(result["payload"], payload))
                self.assertTrue((result["stop_bit"] == code.info[-1]).all())

    def test_high_snr_round_trip(self):
        rng = np.random.default_rng(7)
        rntis = rng.integers(0, 1 << 16, 8)
        enabled = np.ones(8, dtype=bool)
        for code in valid_codes():
            if code.k > code.e // 2:
                continue
            payload, rnti_index, bits = random_blocks(code, 50, rng, rntis)
            llr = channel.quantize(channel.transmit(bits, 8.0, rng))
            result = decoder.sc_flip(code, decoder.rate_recover(code, llr, True), rntis, enabled, 0, True)
            self.assertTrue(result["found"].all())
            self.assertTrue(np.array_equal(result["payload"], payload))

    def test_disabled_rnti_is_not_found(self):
        rng = np.random.default_rng(8)
        rntis = rng.integers(0, 1 << 16, 8)
        enabled = np.ones(8, dtype=bool)
        enabled[3] = False
        code = nr_polar.dci_code(40, 4)
        payload = rng.integers(0, 2, (4, 40)).astype(np.uint8)
        bits = np.array([code.encode(p, rntis[3]) for p in payload])
        alpha = decoder.rate_recover(code, 31 * (1 - 2 * bits.astype(np.int32)), True)
        result = decoder.sc_flip(code, alpha, rntis, enabled, 8, True)
        self.assertFalse(result["found"].any())

    def test_peer_agrees_with_double_sc(self):
        rng = np.random.default_rng(9)
        rntis = rng.integers(0, 1 << 16, 8)
        enabled = np.ones(8, dtype=bool)
        for a, level, esn0 in ((40, 8, -6.0), (64, 16, -8.5)):
            code = nr_polar.dci_code(a, level)
            payload, rnti_index, bits = random_blocks(code, 30, rng, rntis)
            llr = channel.transmit(bits, esn0, rng)
            result = decoder.sc_flip(code, decoder.rate_recover(code, llr, False), rntis, enabled, 0, False)
            for b in range(len(bits)):
                found, index, decoded = decoder.peer_decode(code, llr[b], rntis, enabled)
                self.assertEqual(found, result["found"][b])
                if found:
                    self.assertEqual(index, result["rnti_index"][b])
                    self.assertTrue(np.array_equal(decoded, result["payload"][b]))

    def test_flip_recovers_failed_blocks(self):
        rng = np.random.default_rng(10)
        rntis = rng.integers(0, 1 << 16, 8)
        enabled = np.ones(8, dtype=bool)
        code = nr_polar.dci_code(64, 2)
        payload, rnti_index, bits = random_blocks(code, 2000, rng, rntis)
        llr = channel.quantize(channel.transmit(bits, -1.0, rng))
        alpha = decoder.rate_recover(code, llr, True)
        plain = decoder.sc_flip(code, alpha, rntis, enabled, 0, True)
        flipped = decoder.sc_flip(code, alpha, rntis, enabled, 8, True)
        correct = flipped["found"] & (flipped["payload"] == payload).all(axis=1)
        recovered = correct & ~plain["found"]
        self.assertGreater(recovered.sum(), 0)
        self.assertTrue((flipped["attempts"][recovered] >= 2).all())
        self.assertTrue(np.isin(flipped["flip_bit"][recovered], code.info).all())
        self.assertTrue(np.array_equal(flipped["found"] & plain["found"], plain["found"]))
        self.assertTrue((flipped["attempts"] <= 9).all())


class TimingTest(unittest.TestCase):
    def test_no_skip_costs_1032_cycles(self):
        for pairs in (False, True):
            cycles = decoder.schedule_cycles(np.zeros(512, dtype=bool), pairs=pairs)
            self.assertEqual(cycles.max(), 1032)
            self.assertEqual(cycles[0], 13)

    def test_paired_chain(self):
        mask = np.ones(128, dtype=bool)
        mask[127] = False
        self.assertEqual(decoder.schedule_cycles(mask, pairs=False)[127], 7)
        self.assertEqual(decoder.schedule_cycles(mask, pairs=True)[127], 4)
        # the node of 126 and 127 is Rate-1, so both leaves take cycles of their own
        mask[126] = False
        cycles = decoder.schedule_cycles(mask, pairs=True)
        self.assertEqual((cycles[126], cycles[127]), (5, 6))
        # at N = 512 nothing above stage 5 pairs, and the leaf ends a pair
        for leaf in (0, 511):
            mask = np.ones(512, dtype=bool)
            mask[leaf] = False
            self.assertEqual(decoder.schedule_cycles(mask, pairs=False)[leaf], 4 + 2 + 7)
            self.assertEqual(decoder.schedule_cycles(mask, pairs=True)[leaf], 4 + 2 + 1 + 1 + 2)
            self.assertTrue(decoder.paired_leaves(mask)[leaf])

    def test_pairs_of_a_stage_3_node(self):
        mask = np.ones(16, dtype=bool)
        mask[[3, 5, 6, 7]] = False
        cycles = decoder.schedule_cycles(mask, pairs=True)
        self.assertEqual(cycles[[3, 5, 6, 7]].tolist(), [2, 4, 6, 7])
        self.assertEqual(np.flatnonzero(decoder.paired_leaves(mask)).tolist(), [3])

    def test_pairs_below_an_n32_root(self):
        # worked by hand: pairs (4,0)+(3,1), (2,3)+(1,7), (4,1)+(3,2), (2,5)+(1,11), (3,3)+(2,6),
        # (1,13)+leaf 27 and (2,7)+(1,14)
        mask = np.ones(32, dtype=bool)
        live = [15, 23, 27, 29, 30, 31]
        mask[live] = False
        cycles = decoder.schedule_cycles(mask, pairs=True)
        self.assertEqual(cycles[live].tolist(), [3, 6, 8, 10, 12, 13])
        self.assertEqual(np.flatnonzero(decoder.paired_leaves(mask)).tolist(), [27])

    def test_full_length_is_last_step(self):
        for code in valid_codes():
            cycles = decoder.decision_cycles(code.a, code.level)
            self.assertEqual(cycles[code.info[-1]], cycles.max())
            self.assertTrue((cycles[code.info] > 0).all())
            self.assertTrue((np.diff(cycles[cycles > 0]) > 0).all())


def read_occasion(path):
    lists = ("dci", "model", "beat", "cand", "rnti", "sent", "record", "attempt")
    occasion = {key: [] for key in lists}
    ended = False
    for line in path.read_text().splitlines():
        key, *fields = line.split()
        if key == "end":
            ended = True
        elif key in occasion:
            occasion[key].append(fields)
        else:
            occasion[key] = fields
        if not ended:
            occasion.setdefault("before_end", []).append(key)
    return occasion


def unpack_beats(beats):
    llrs = []
    for _, _, tdata in beats:
        value = int(tdata, 16)
        for lane in range(gen_vectors.BEAT_LLRS):
            field = value >> (6 * lane) & 0x3F
            llrs.append(field - 64 if field >= 32 else field)
    return llrs


class VectorTest(unittest.TestCase):
    def generate(self, folder, *options):
        arguments = [str(folder), "--seed", "11", "--count", "3", *options]
        return gen_vectors.write(gen_vectors.parser().parse_args(arguments))

    def test_random_occasions_decode_every_dci(self):
        with tempfile.TemporaryDirectory() as folder:
            occasions, paths = self.generate(pathlib.Path(folder))
            for occasion, path in zip(occasions, paths):
                text = read_occasion(path)
                cces, hyps, cands, dcis, beats = (int(field) for field in text["occasion"][1:])
                self.assertEqual(beats, -(-cces * 108 // 8))
                self.assertEqual(len(text["beat"]), beats)
                self.assertEqual([beat[:2] for beat in text["beat"][:1]], [["1", "0"]])
                self.assertEqual(text["beat"][-1][1], "1")
                self.assertEqual(sum(beat[0] == "1" for beat in text["beat"]), 1)
                self.assertEqual(unpack_beats(text["beat"])[: cces * 108], occasion.llrs.tolist())
                self.assertLessEqual(hyps, gen_vectors.MAX_HYP)
                counts = (len(text["cand"]), len(text["dci"]), len(text["model"]))
                self.assertEqual(counts, (cands, dcis, hyps))

                hypotheses = list(occasion.hypotheses())
                for level, start, size_index, rnti_index, payload in text["dci"]:
                    key = (int(level), int(start), int(size_index))
                    for hyp in (h for h, value in enumerate(hypotheses) if value == key):
                        model = text["model"][hyp]
                        self.assertEqual(model[1], "1")
                        self.assertEqual(model[3], rnti_index)
                        self.assertEqual(model[8], payload)

    def test_noise_only_finds_nothing(self):
        with tempfile.TemporaryDirectory() as folder:
            _, paths = self.generate(pathlib.Path(folder), "--noise-only", "--snr", "0", "--retries", "2")
            for path in paths:
                text = read_occasion(path)
                self.assertEqual(text["dci"], [])
                self.assertTrue(all(model[1] in ("2", "6") for model in text["model"]))

    def test_directed_grid(self):
        with tempfile.TemporaryDirectory() as folder:
            sizes = ["--sizes", "23", "24", "70", "71", "140"]
            _, paths = self.generate(pathlib.Path(folder), "--mode", "directed", *sizes)
            self.assertEqual(len(paths), 25)
            statuses = [read_occasion(path)["model"][0][1] for path in paths]
            self.assertEqual(statuses.count("6"), 1)
            self.assertEqual(statuses.count("1"), 24)


class CaseTest(unittest.TestCase):
    def generate(self, name, seed=1):
        with tempfile.TemporaryDirectory() as folder:
            arguments = [folder, "--case", name, "--seed", str(seed)]
            with contextlib.redirect_stdout(io.StringIO()):
                gen_vectors.write(gen_vectors.parser().parse_args(arguments))
            text = read_occasion(pathlib.Path(folder) / "occ_0000.txt")
        self.assertEqual(text["case"], [name, str(seed)])
        before = set(text["before_end"])
        self.assertFalse(before & {"case", "sent", "record", "attempt"})
        self.assertEqual(len(text["record"]), len(text["model"]))
        return text

    def code(self, text, hyp=0):
        a = int(text["size"][2])
        return nr_polar.dci_code(a, int(text["cand"][hyp][1]))

    def attempts(self, text, hyp):
        return [fields[1:] for fields in text["attempt"] if int(fields[0]) == hyp]

    def role(self, code, bit):
        return int(code.roles[np.searchsorted(code.info, int(bit))]) - code.a

    def test_crc_flip(self):
        text = self.generate("crc_flip")
        code = self.code(text)
        status, attempts, rnti, _, flipped = text["model"][0][1:6]
        self.assertEqual((status, rnti), ("1", text["dci"][0][3]))
        self.assertGreater(int(attempts), 1)
        self.assertGreaterEqual(self.role(code, flipped), 0)
        self.assertEqual(text["model"][0][8], text["dci"][0][4])

    def test_last_bit_flip(self):
        text = self.generate("last_bit_flip", 4)
        code = self.code(text)
        retries = int(text["retries"][0])
        status, attempts, _, _, flipped = text["model"][0][1:6]
        self.assertEqual((status, int(attempts), int(flipped)), ("1", retries + 1, code.info[-1]))
        first = self.attempts(text, 0)[0]
        self.assertEqual((int(first[2]), first[3]), (code.info[-1], "0"))

    def test_mask_empty_first(self):
        text = self.generate("mask_empty_first")
        code = self.code(text)
        _, _, stop, passed, mask, _ = self.attempts(text, 0)[0]
        self.assertEqual((passed, mask), ("0", "00"))
        self.assertGreaterEqual(self.role(code, stop), nr_polar.CRC_PLAIN)
        self.assertLess(int(stop), code.info[-1])
        self.assertEqual(text["dci"], [])
        self.assertEqual(len(text["sent"]), 1)

    def test_mask_empty_retry(self):
        text = self.generate("mask_empty_retry")
        code = self.code(text)
        first, *retries = self.attempts(text, 0)
        self.assertLess(self.role(code, first[2]), nr_polar.CRC_PLAIN)
        mask_stops = [
            attempt for attempt in retries
            if attempt[3:5] == ["0", "00"] and self.role(code, attempt[2]) >= nr_polar.CRC_PLAIN
            and int(attempt[2]) < code.info[-1]
        ]
        self.assertTrue(mask_stops)

    def test_short_list(self):
        text = self.generate("short_list")
        status, attempts = text["model"][0][1:3]
        self.assertEqual(status, "2")
        self.assertLess(int(attempts), int(text["retries"][0]) + 1)
        self.assertEqual(text["model"][1][1], "1")

    def test_rnti_absent(self):
        text = self.generate("rnti_absent")
        self.assertEqual((text["size"][2], text["retries"][0]), ("140", "8"))
        self.assertGreater(len(text["model"]), 1)
        self.assertTrue(all(model[1:3] == ["2", "9"] for model in text["model"]))
        values = {int(fields[2], 16) for fields in text["rnti"] if fields[1] == "1"}
        self.assertTrue(all(int(fields[3], 16) not in values for fields in text["sent"]))

    def test_dup_levels(self):
        for seed in (1, 2):
            text = self.generate("dup_levels", seed)
            records = [record[1:] for record in text["record"][:2]]
            self.assertEqual(records, [["1", "0", "0"], ["7", "0", "0"]])
            self.assertEqual({text["cand"][0][1], text["cand"][1][1]}, {"8", "16"})
            self.assertEqual(text["model"][0][8], text["model"][1][8])

    def test_dup_disjoint(self):
        text = self.generate("dup_disjoint")
        self.assertEqual([record[1] for record in text["record"][:2]], ["1", "1"])
        first, second = ((int(cand[1]), int(cand[2])) for cand in text["cand"][:2])
        self.assertEqual(first[1] + first[0], second[1])
        self.assertEqual(text["model"][0][8], text["model"][1][8])

    def test_dup_other_rnti(self):
        text = self.generate("dup_other_rnti")
        self.assertEqual([record[1] for record in text["record"][:2]], ["1", "1"])
        self.assertNotEqual(text["model"][0][3], text["model"][1][3])
        self.assertEqual(text["model"][0][8], text["model"][1][8])

    def test_dup_full(self):
        text = self.generate("dup_full")
        records = [record[1:] for record in text["record"]]
        self.assertEqual(records[1], ["7", "0", "0"])
        self.assertEqual(sum(record[0] in ("1", "7") for record in records), len(records))
        self.assertGreater(len(records), gen_vectors.DUP_ENTRIES + 1)
        late = gen_vectors.DUP_ENTRIES + 1
        self.assertEqual(records[late], ["7", str(late - 1), "0"])
        unchecked = [hyp for hyp, record in enumerate(records) if record[2] == "1"]
        self.assertEqual(unchecked, list(range(late + 1, len(records))))


class TraceTest(unittest.TestCase):
    def test_trace_covers_every_stop(self):
        with tempfile.TemporaryDirectory() as folder:
            arguments = [folder, "--mode", "trace", "--seed", "5"]
            with contextlib.redirect_stdout(io.StringIO()):
                blocks = gen_vectors.write(gen_vectors.parser().parse_args(arguments))
            lines = (pathlib.Path(folder) / "trace.txt").read_text().splitlines()
        self.assertEqual(lines[0], f"blocks {len(blocks)}")
        self.assertEqual(lines[-1], "end")
        kinds = set()
        for block in blocks:
            code = block["code"]
            for attempt in block["result"]["trace"]:
                decisions = [bit for bit, *_ in attempt["decisions"]]
                self.assertEqual(decisions, sorted(decisions))
                self.assertEqual(decisions[-1], attempt["stop_bit"])
                self.assertTrue(set(np.flatnonzero(~code.schedule)) >= set(decisions))
                kinds.add("pass" if attempt["passed"] else gen_vectors.stop_kind(code, attempt))
            if len(block["result"]["list_bits"]) < block["retries"]:
                kinds.add("short list")
        self.assertEqual(kinds, {"pass", "parity", "mask", "short list"})
        self.assertGreater(sum(len(block["result"]["trace"]) for block in blocks), 300)


if __name__ == "__main__":
    unittest.main()
