import itertools
import pathlib
import subprocess
import sys
import tempfile
import traceback

import numpy as np

HERE = pathlib.Path(__file__).resolve().parent
sys.path.insert(0, str(HERE))
import spt_float as model  # noqa: E402

TESTS = []


def test(function):
    TESTS.append(function)
    return function


def brute_force(job):
    sigma2 = model.nvar_float(job.nvar)
    tables = [model.symbol_bits(order) for order in job.orders]
    llr = np.empty((job.count, job.bits))
    ml_bits = np.empty((job.count, job.bits), dtype=np.uint8)
    for e in range(job.count):
        h = model.to_float(job.channels[job.group_of[e]])
        y = model.to_float(job.received[e])
        prior = [0] * job.bits if job.apriori is None else [int(a) for a in job.apriori[e]]
        best = {}
        ml = (np.inf, None)
        for choice in itertools.product(*[range(order) for order in job.orders]):
            bits = np.concatenate([tables[l][s] for l, s in enumerate(choice)])
            x = [model.modulate(tables[l][s], job.orders[l]) for l, s in enumerate(choice)]
            metric = 0.0
            for port in range(model.PORTS):
                residual = y[port] - sum(h[port, l] * x[l] for l in range(job.layers))
                metric += residual.real ** 2 + residual.imag ** 2
            for bit, a in zip(bits, prior):
                if bit != (1 if a < 0 else 0):
                    metric += sigma2 * abs(a) / 4.0
            if metric < ml[0]:
                ml = (metric, bits)
            for position, bit in enumerate(bits):
                key = (position, int(bit))
                best[key] = min(best.get(key, np.inf), metric)
        for position in range(job.bits):
            llr[e, position] = (best[(position, 1)] - best[(position, 0)]) / sigma2
        ml_bits[e] = ml[1]
    return llr, ml_bits


@test
def mapping_round_trip():
    for order, width in model.QAM_BITS.items():
        table = model.symbol_bits(order)
        points = model.modulate(table, order)
        assert len(np.unique(np.round(points, 12))) == order
        assert abs(np.mean(np.abs(points) ** 2) - 1.0) < 1e-12
        assert np.array_equal(model.demodulate(points, order), table)
        rng = np.random.default_rng(order)
        bits = rng.integers(0, 2, size=(500, width))
        assert np.array_equal(model.demodulate(model.modulate(bits, order), order), bits)


@test
def mapping_matches_38211_formulas():
    for b in itertools.product((0, 1), repeat=2):
        assert np.isclose(model.modulate(b, 4), ((1 - 2 * b[0]) + 1j * (1 - 2 * b[1])) / np.sqrt(2))
    for b in itertools.product((0, 1), repeat=4):
        expected = ((1 - 2 * b[0]) * (2 - (1 - 2 * b[2]))
                    + 1j * (1 - 2 * b[1]) * (2 - (1 - 2 * b[3]))) / np.sqrt(10)
        assert np.isclose(model.modulate(b, 16), expected)
    for b in itertools.product((0, 1), repeat=6):
        expected = ((1 - 2 * b[0]) * (4 - (1 - 2 * b[2]) * (2 - (1 - 2 * b[4])))
                    + 1j * (1 - 2 * b[1]) * (4 - (1 - 2 * b[3]) * (2 - (1 - 2 * b[5])))) / np.sqrt(42)
        assert np.isclose(model.modulate(b, 64), expected)
    for b in itertools.product((0, 1), repeat=8):
        expected = ((1 - 2 * b[0]) * (8 - (1 - 2 * b[2]) * (4 - (1 - 2 * b[4]) * (2 - (1 - 2 * b[6]))))
                    + 1j * (1 - 2 * b[1]) * (8 - (1 - 2 * b[3]) * (4 - (1 - 2 * b[5]) * (2 - (1 - 2 * b[7]))))
                    ) / np.sqrt(170)
        assert np.isclose(model.modulate(b, 256), expected)


@test
def mapping_matches_label_table():
    rules = {
        4: [lambda s: s < 0],
        16: [lambda s: s < 0, lambda s: abs(s) == 3],
        64: [lambda s: s < 0, lambda s: abs(s) >= 5, lambda s: abs(s) in (1, 7)],
        256: [lambda s: s < 0, lambda s: abs(s) >= 9, lambda s: abs(s) in (1, 3, 13, 15),
              lambda s: abs(s) in (1, 7, 9, 15)],
    }
    for order, labels in rules.items():
        scale = np.sqrt(2.0 * (order - 1) / 3.0)
        for bits, point in zip(model.symbol_bits(order), model.constellation(order)):
            real, imag = int(round(point.real * scale)), int(round(point.imag * scale))
            assert list(bits[0::2]) == [int(rule(real)) for rule in labels]
            assert list(bits[1::2]) == [int(rule(imag)) for rule in labels]


@test
def quantization_rounding_and_saturation():
    values = np.array([0.5, -0.5, 1.5, -1.5, 0.49, -0.49, 32767.5, -32768.5, 40000.0]) / 2048
    codes = model.quantize(values + 1j * values[::-1])
    expected = np.array([1, -1, 2, -2, 0, 0, 32767, -32768, 32767])
    assert np.array_equal(codes.real, expected) and np.array_equal(codes.imag, expected[::-1])
    assert model.nvar_code(model.noise_variance(15.0)) == int(np.floor(10 ** -1.5 * 2 ** 22 + 0.5))
    assert model.nvar_code(1e-12) == 1
    assert model.nvar_code(1e9) == model.NVAR_MAX


@test
def qr_against_scipy():
    rng = np.random.default_rng(3)
    for layers, snr_db in [(1, 10), (2, 0), (4, 15), (4, 30), (8, 20), (8, -5)]:
        for _ in range(10):
            h = model.to_float(model.quantize(
                (rng.standard_normal((64, layers)) + 1j * rng.standard_normal((64, layers))) / np.sqrt(2)))
            sigma2 = model.nvar_float(model.nvar_code(model.noise_variance(snr_db)))
            order, q, r = model.sorted_mmse_qr(h, sigma2)
            ok, errors = model.check_qr(h, sigma2, order, q, r)
            assert ok, (layers, snr_db, errors)
            assert sorted(order) == list(range(layers))


@test
def qr_identical_columns():
    rng = np.random.default_rng(4)
    column = model.quantize((rng.standard_normal(64) + 1j * rng.standard_normal(64)) / np.sqrt(2))
    h = model.to_float(np.stack([column, column, column * 0 + 1], axis=1))
    for sigma2 in (1e-3, 0.1):
        order, q, r = model.sorted_mmse_qr(h, sigma2)
        ok, errors = model.check_qr(h, sigma2, order, q, r)
        assert ok, errors
        assert np.all(np.diag(r).real >= np.sqrt(sigma2) * (1 - 1e-12))


@test
def qr_sort_takes_least_residual():
    rng = np.random.default_rng(5)
    for layers in (2, 4, 8):
        h = (rng.standard_normal((64, layers)) + 1j * rng.standard_normal((64, layers))) / np.sqrt(2)
        h *= rng.uniform(0.2, 2.0, size=layers)
        sigma2 = 0.05
        order, q, r = model.sorted_mmse_qr(h, sigma2)
        full = model.augmented(h, sigma2)
        for k in range(layers):
            basis = q[:, :k]
            for j in range(layers):
                if j in order[:k]:
                    continue
                residual = full[:, j] - basis @ (basis.conj().T @ full[:, j])
                assert r[k, k].real <= np.linalg.norm(residual) + 1e-12


@test
def qr_ties_take_lowest_index():
    h = np.zeros((64, 3), dtype=complex)
    h[0, 0] = h[1, 1] = h[2, 2] = 1.0
    order, _, _ = model.sorted_mmse_qr(h, 0.01)
    assert list(order) == [0, 1, 2]
    h[2, 2] = 0.5
    order, _, _ = model.sorted_mmse_qr(h, 0.01)
    assert list(order) == [2, 0, 1]


@test
def regularized_tree_metric_is_ml_plus_constant():
    rng = np.random.default_rng(6)
    orders = (16, 4, 64)
    job, _ = model.generate(orders, 3.0, 1, 6, 1)
    h = model.to_float(job.channels[0])
    y = model.to_float(job.received[0])
    sigma2 = model.nvar_float(job.nvar)
    order, q, r = model.sorted_mmse_qr(h, sigma2)
    offsets = []
    for _ in range(50):
        x = np.array([rng.choice(model.constellation(o)) for o in orders])
        offsets.append(model.tree_metric(q, r, order, sigma2, orders, y, x) - np.sum(np.abs(y - h @ x) ** 2))
    assert np.ptp(offsets) < 1e-9 * (1 + abs(offsets[0])), np.ptp(offsets)


@test
def exhaustive_matches_brute_force():
    for orders, snr_db in [((4,), -10.0), ((4, 4), -10.0), ((16,), -8.0), ((4, 16), -10.0), ((4, 16, 4), -12.0)]:
        job, _ = model.generate(orders, snr_db, 3, sum(orders) + len(orders), 2)
        llr, ml_bits, ml_metric = model.max_log(job, batch=2)
        reference_llr, reference_bits = brute_force(job)
        assert np.allclose(llr, reference_llr, rtol=1e-9, atol=1e-9), orders
        assert np.array_equal(ml_bits, reference_bits), orders
        codes = model.llr_codes(llr, ml_bits, job.clip)
        assert np.array_equal(codes, model.llr_codes(reference_llr, reference_bits, job.clip))
        assert np.any(np.abs(codes) < job.clip), "every llr clipped, case too easy"


def flagged_job(orders, snr_db, count, seed, group, clip=model.CLIP_DEFAULT, sigma_a=2.0435, bytes_=None):
    job, sent = model.generate(orders, snr_db, count, seed, group, clip)
    if bytes_ is None:
        job.apriori = model.consistent_apriori(sent, sigma_a, np.random.default_rng(seed + 1000))
    else:
        job.apriori = np.broadcast_to(np.asarray(bytes_, dtype=np.int64), (count, job.bits)).copy()
    return job, sent


@test
def exhaustive_with_apriori_matches_brute_force():
    cases = [((4,), -10.0, None), ((4, 4), -8.0, None), ((16,), -8.0, None), ((4, 16), -10.0, None),
             ((4, 16, 4), -12.0, None), ((16, 4), -6.0, -128), ((4, 4), -6.0, 127), ((16,), -4.0, [-128, 127, -5, 90])]
    for orders, snr_db, fixed in cases:
        job, _ = flagged_job(orders, snr_db, 3, sum(orders) + 5, 2, bytes_=fixed)
        llr, ml_bits, _ = model.max_log(job, batch=2)
        reference_llr, reference_bits = brute_force(job)
        assert np.allclose(llr, reference_llr, rtol=1e-9, atol=1e-9), orders
        assert np.array_equal(ml_bits, reference_bits), orders
        le = model.extrinsic(job, llr)
        assert np.allclose(le, llr - job.apriori / 4.0, atol=1e-12)
        codes = model.extrinsic_codes(le, job.clip)
        assert np.all(np.abs(codes) <= job.clip)


@test
def zero_apriori_gives_the_unflagged_result():
    for orders, snr_db in [((16,) * 4, 0.0), ((256, 256), 5.0), ((4, 64), -3.0)]:
        plain, _ = model.generate(orders, snr_db, 24, 31, 8, 127)
        zero, _ = flagged_job(orders, snr_db, 24, 31, 8, 127, bytes_=0)
        llr, ml_bits, metric = model.max_log(plain)
        zero_llr, zero_bits, zero_metric = model.max_log(zero)
        assert np.array_equal(llr, zero_llr) and np.array_equal(ml_bits, zero_bits)
        assert np.array_equal(metric, zero_metric)
        assert np.array_equal(model.extrinsic_codes(model.extrinsic(zero, zero_llr), 127),
                              model.llr_codes(llr, ml_bits, 127))


@test
def strong_apriori_decides_the_ml_bits():
    # a-priori far beyond the channel evidence at a low snr fixes the map decision
    job, sent = model.generate((16, 16), -20.0, 30, 41, 8, 127)
    job.apriori = np.where(sent == 0, 127, -128).astype(np.int64)
    llr, ml_bits, _ = model.max_log(job)
    assert np.array_equal(ml_bits, sent)
    le = model.extrinsic(job, llr)
    assert np.all(np.abs(le) < 16.0), np.abs(le).max()


@test
def consistent_apriori_draws():
    assert abs(model.mutual_information(2.0435) - 0.5) < 1e-4
    assert model.mutual_information(1.0) < 0.5 < model.mutual_information(3.0)

    class Still:
        def standard_normal(self, shape):
            return np.zeros(shape)

    sent = np.array([[0, 1, 0, 1]])
    mu = 2.0435 ** 2 / 2.0
    expected = np.floor(4 * mu + 0.5)
    assert np.array_equal(model.consistent_apriori(sent, 2.0435, Still()), [[expected, -expected] * 2])
    assert np.array_equal(model.consistent_apriori(sent, 10.0, Still()), [[127, -128, 127, -128]])

    rng = np.random.default_rng(8)
    sent = rng.integers(0, 2, size=(200000, 1))
    values = model.consistent_apriori(sent, 2.0435, rng)
    assert values.dtype == np.int64 and values.min() >= -128 and values.max() <= 127
    la = values / 4.0
    assert abs(np.mean(la[sent == 0]) - mu) < 0.02 and abs(np.mean(la[sent == 1]) + mu) < 0.02
    assert abs(np.std(la[sent == 0]) - 2.0435) < 0.02
    # the quantized llrs keep about the mutual information of the model
    information = 1.0 - np.mean(np.logaddexp(0.0, -la * (1 - 2 * sent)) / np.log(2.0))
    assert abs(information - 0.5) < 0.01, information


@test
def extrinsic_code_rounding():
    le = np.array([0.125, 0.124, -0.125, -0.124, 31.875, -40.0, 0.0])
    assert list(model.extrinsic_codes(le, 127)) == [1, 0, -1, 0, 127, -127, 0]
    assert list(model.extrinsic_codes(le, 3)) == [1, 0, -1, 0, 3, -3, 0]


def direct(job, e):
    h = model.to_float(job.channels[job.group_of[e]])
    y = model.to_float(job.received[e])
    grids = np.meshgrid(*[np.arange(order) for order in job.orders], indexing="ij")
    choice = np.stack([grid.ravel() for grid in grids], axis=1)
    x = np.stack([model.constellation(order)[choice[:, l]] for l, order in enumerate(job.orders)], axis=1)
    bits = np.concatenate([model.symbol_bits(order)[choice[:, l]] for l, order in enumerate(job.orders)], axis=1)
    metric = np.sum(np.abs(y[None, :] - x @ h.T) ** 2, axis=1)
    llr = [(metric[bits[:, k] == 1].min() - metric[bits[:, k] == 0].min()) / model.nvar_float(job.nvar)
           for k in range(job.bits)]
    return np.array(llr), bits[metric.argmin()], metric.min()


@test
def exhaustive_matches_direct_metric():
    for orders, snr_db in [((4, 16, 4, 4), -10.0), ((16,) * 4, -6.0), ((256, 256), 3.0), ((4,) * 5, -12.0),
                           ((64, 4, 16), -4.0)]:
        job, _ = model.generate(orders, snr_db, 2, len(orders) * 7, 1)
        llr, ml_bits, ml_metric = model.max_log(job)
        for e in range(job.count):
            reference_llr, reference_bits, reference_metric = direct(job, e)
            assert np.allclose(llr[e], reference_llr, rtol=1e-9, atol=1e-7), orders
            assert np.array_equal(ml_bits[e], reference_bits), orders
            assert np.isclose(ml_metric[e], reference_metric, rtol=1e-10), orders


@test
def llr_code_rounding():
    llr = np.array([0.125, 0.124, 0.375, -0.375, 15.875, 100.0, 0.0])
    bits = np.array([0, 0, 0, 1, 0, 1, 0], dtype=np.uint8)
    assert list(model.llr_codes(llr, bits, 64)) == [1, 0, 2, -2, 64, -64, 0]
    assert list(model.llr_codes(llr, bits, 1)) == [1, 0, 1, -1, 1, -1, 0]


@test
def llr_sign_is_ml_bit_and_within_clip():
    for orders, snr_db, clip in [((16,) * 4, 0.0, 64), ((256, 256), 12.0, 127), ((4, 64, 16), -4.0, 1),
                                 ((64, 16, 4), 8.0, 20)]:
        job, _ = model.generate(orders, snr_db, 40, 11, 8, clip)
        llr, ml_bits, _ = model.max_log(job)
        codes = model.llr_codes(llr, ml_bits, clip)
        assert np.all(np.abs(codes) <= clip)
        assert np.all((codes >= 0) | (ml_bits == 1)) and np.all((codes <= 0) | (ml_bits == 0))
        assert np.all(np.sign(llr[codes != 0]) == np.sign(codes[codes != 0]))


@test
def all_zero_received_vector_ties():
    job, _ = model.generate((16, 16), 10.0, 2, 12, 2)
    job.received[:] = 0
    llr, ml_bits, ml_metric = model.max_log(job)
    codes = model.llr_codes(llr, ml_bits, job.clip)
    sign_bits = [0, 1, 4, 5]
    assert np.all(codes[:, sign_bits] == 0)
    assert np.all(np.abs(llr[:, sign_bits]) < 1e-9)
    assert np.all(ml_metric >= 0)

    # the tie between x and -x goes to the lower hypothesis index, which has b0 = 0 on layer 0
    assert np.all(ml_bits[:, 0] == 0)


@test
def case_and_result_files_round_trip():
    with tempfile.TemporaryDirectory() as folder:
        path = pathlib.Path(folder)
        first, _ = model.generate((4, 16), 5.0, 7, 21, 3, 50)
        second, _ = model.generate((64,), 9.0, 4, 22, 4)
        model.write_cases(path / "x.cases", [first, second], ["round trip"])
        jobs = model.read_cases(path / "x.cases")
        assert len(jobs) == 2
        for original, copy in zip((first, second), jobs):
            assert copy.orders == original.orders and copy.group == original.group
            assert copy.nvar == original.nvar and copy.clip == original.clip
            assert np.array_equal(copy.channels, original.channels)
            assert np.array_equal(copy.received, original.received)
            assert np.array_equal(copy.group_of, original.group_of)
        third, _ = flagged_job((16, 4), 0.0, 5, 23, 2, 127)
        model.write_cases(path / "y.cases", [first, third, second])
        jobs = model.read_cases(path / "y.cases")
        assert [job.flagged for job in jobs] == [False, True, False]
        assert np.array_equal(jobs[1].apriori, third.apriori) and jobs[1].apriori.shape == (5, 6)

        # a-priori records that do not fit their job
        text = open(path / "y.cases").read().splitlines()
        first_apri = next(i for i, line in enumerate(text) if line.startswith("apri "))
        spoiled = {
            "short": text[:first_apri] + [" ".join(text[first_apri].split()[:-1])] + text[first_apri + 1:],
            "range": text[:first_apri] + ["apri 200 0 0 0 0 0"] + text[first_apri + 1:],
            "missing": text[:first_apri + 2] + [line for line in text[first_apri + 2:first_apri + 4]
                                                if not line.startswith("apri ")] + text[first_apri + 4:],
            "twice": text[:first_apri] + [text[first_apri]] + text[first_apri:],
            "dangling": text + [text[first_apri]],
        }
        for name, lines in spoiled.items():
            open(path / "bad.cases", "w").write("\n".join(lines) + "\n")
            try:
                model.read_cases(path / "bad.cases")
            except ValueError:
                continue
            raise AssertionError(f"{name} a-priori record accepted")

        codes = [np.array([5, -3, 0]), np.array([1, 2, 3, 4, -5, -6])]
        model.write_results(path / "x.res", codes, [0, 1], [17, 300], [[0, 1, 0], [0, 0, 0, 0, 1, 1]])
        rows = model.read_results(path / "x.res")
        assert rows[1][:3] == (1, 1, 300) and list(rows[1][3]) == [0, 0, 0, 0, 1, 1]
        assert list(rows[0][4]) == [5, -3, 0]


@test
def compare_passes_model_and_catches_errors():
    script = [sys.executable, str(HERE / "accuracy.py")]
    with tempfile.TemporaryDirectory() as folder:
        cases, results = f"{folder}/c.cases", f"{folder}/c.res"
        subprocess.run(script + ["gen", "--layers", "2", "--qam", "4,16", "--snr-db", "-2", "--count", "60",
                                 "--seed", "5", "--group", "32", "--out", cases], check=True, capture_output=True)
        subprocess.run(script + ["ref", "--cases", cases, "--out", results], check=True, capture_output=True)
        bounds = ["--llr-bound", "1.0", "--ml-bound", "1.0", "--max-flagged", "0"]
        run = subprocess.run(script + ["compare", "--cases", cases, "--results", results] + bounds,
                             capture_output=True, text=True)
        assert run.returncode == 0, run.stdout + run.stderr
        assert "llr_within_1lsb              1.000000" in run.stdout

        lines = open(results).read().splitlines()
        tokens = lines[3].split()
        small = next(i for i in range(5, len(tokens)) if abs(int(tokens[i])) < 60)
        tokens[small] = str(int(tokens[small]) + 2)
        tokens[2] = "1"
        lines[3] = " ".join(tokens)
        open(results, "w").write("\n".join(lines) + "\n")
        run = subprocess.run(script + ["compare", "--cases", cases, "--results", results] + bounds,
                             capture_output=True, text=True)
        assert run.returncode != 0
        assert "FAIL llr_within_1lsb" in run.stdout and "FAIL budget_exhausted" in run.stdout


@test
def compare_judges_extrinsic_bytes():
    script = [sys.executable, str(HERE / "accuracy.py")]
    with tempfile.TemporaryDirectory() as folder:
        cases, results = f"{folder}/c.cases", f"{folder}/c.res"
        subprocess.run(script + ["gen", "--layers", "2", "--qam", "16", "--snr-db", "0", "--count", "60",
                                 "--seed", "7", "--group", "32", "--clip", "127", "--apri-sigma", "2.0435",
                                 "--out", cases], check=True, capture_output=True)
        assert all(job.flagged for job in model.read_cases(cases))
        subprocess.run(script + ["ref", "--cases", cases, "--out", results], check=True, capture_output=True)
        bounds = ["--llr-bound", "1.0", "--max-flagged", "0"]
        run = subprocess.run(script + ["compare", "--cases", cases, "--results", results] + bounds,
                             capture_output=True, text=True)
        assert run.returncode == 0, run.stdout + run.stderr
        assert "flagged_bits                 480" in run.stdout
        unclipped = float(run.stdout.split("extrinsic_unclipped")[1].split()[0])
        assert 0.2 < unclipped < 1.0, unclipped

        good = open(results).read().splitlines()
        tokens = good[2].split()
        small = next(i for i in range(5, len(tokens)) if abs(int(tokens[i])) < 100)
        tokens[small] = str(int(tokens[small]) + 2)
        open(results, "w").write("\n".join(good[:2] + [" ".join(tokens)] + good[3:]) + "\n")
        run = subprocess.run(script + ["compare", "--cases", cases, "--results", results] + bounds,
                             capture_output=True, text=True)
        assert run.returncode != 0 and "FAIL llr_within_1lsb" in run.stdout

        # results of a detector that was not told the job is flagged
        tokens = good[2].split()
        tokens[2] = "0"
        open(results, "w").write("\n".join(good[:2] + [" ".join(tokens)] + good[3:]) + "\n")
        run = subprocess.run(script + ["compare", "--cases", cases, "--results", results] + bounds,
                             capture_output=True, text=True)
        assert run.returncode != 0 and "a-priori flag" in run.stdout


@test
def compare_fails_without_comparable_results():
    script = [sys.executable, str(HERE / "accuracy.py")]
    bounds = ["--llr-bound", "0.99", "--max-flagged", "0"]

    def compare(cases, results):
        run = subprocess.run(script + ["compare", "--cases", cases, "--results", results] + bounds,
                             capture_output=True, text=True)
        assert run.returncode != 0 and "FAIL" in run.stdout, run.stdout + run.stderr
        return run.stdout

    with tempfile.TemporaryDirectory() as folder:
        cases, results = f"{folder}/c.cases", f"{folder}/c.res"
        subprocess.run(script + ["gen", "--layers", "2", "--qam", "16", "--snr-db", "0", "--count", "40",
                                 "--seed", "9", "--group", "16", "--out", cases], check=True, capture_output=True)
        subprocess.run(script + ["ref", "--cases", cases, "--out", results], check=True, capture_output=True)
        good = open(results).read().splitlines()

        # node counts and hard bits the block does not show
        lines = []
        for line in good:
            tokens = line.split()
            tokens[3] = tokens[4] = "-"
            lines.append(" ".join(tokens))
        open(results, "w").write("\n".join(lines) + "\n")
        run = subprocess.run(script + ["compare", "--cases", cases, "--results", results] + bounds,
                             capture_output=True, text=True)
        assert run.returncode == 0 and "nodes_mean                   -" in run.stdout, run.stdout + run.stderr

        assert "no such file" in compare(cases, f"{folder}/missing.res").lower()
        compare(f"{folder}/missing.cases", results)
        open(f"{folder}/empty.cases", "w").write("# nothing\n")
        open(f"{folder}/empty.res", "w").write("")
        assert "no elements" in compare(f"{folder}/empty.cases", f"{folder}/empty.res")
        open(f"{folder}/short.res", "w").write("\n".join(good[:-1]) + "\n")
        compare(cases, f"{folder}/short.res")
        for spoiled in ("res 3 0 x", "res 3 0 12 01x1 1 2 3 4 5 6 7 8", "llr 3 0 12 - 1 2"):
            open(f"{folder}/bad.res", "w").write("\n".join(good[:3] + [spoiled] + good[4:]) + "\n")
            compare(cases, f"{folder}/bad.res")
        open(f"{folder}/bad.cases", "w").write(open(cases).read().replace("elem ", "elem 1 ", 1))
        compare(f"{folder}/bad.cases", results)


def main():
    passed = failed = 0
    for function in TESTS:
        try:
            function()
            passed += 1
            print(f"pass {function.__name__}")
        except Exception:
            failed += 1
            print(f"FAIL {function.__name__}")
            traceback.print_exc()
    print(f"{passed} passed, {failed} failed")
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
