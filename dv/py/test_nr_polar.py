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
        cycles = decoder.schedule_cycles(np.zeros(512, dtype=bool), merges=False)
        self.assertEqual(cycles.max(), 1032)
        self.assertEqual(cycles[0], 13)

    def test_merged_chain(self):
        mask = np.ones(128, dtype=bool)
        mask[127] = False
        self.assertEqual(decoder.schedule_cycles(mask, merges=False)[127], 7)
        self.assertEqual(decoder.schedule_cycles(mask, merges=True)[127], 4)
        mask[126] = False
        cycles = decoder.schedule_cycles(mask, merges=True)
        self.assertEqual((cycles[126], cycles[127]), (5, 6))

    def test_full_length_is_last_step(self):
        for code in valid_codes():
            cycles = decoder.decision_cycles(code.a, code.level)
            self.assertEqual(cycles[code.info[-1]], cycles.max())
            self.assertTrue((cycles[code.info] > 0).all())
            self.assertTrue((np.diff(cycles[cycles > 0]) > 0).all())


def read_occasion(path):
    occasion = {"dci": [], "model": [], "beat": [], "cand": []}
    for line in path.read_text().splitlines():
        key, *fields = line.split()
        if key in occasion:
            occasion[key].append(fields)
        elif key != "end":
            occasion[key] = fields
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


if __name__ == "__main__":
    unittest.main()
