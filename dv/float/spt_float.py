import dataclasses

import numpy as np

PORTS = 64
SAMPLE_FRAC_BITS = 11
NVAR_FRAC_BITS = 22
NVAR_MAX = (1 << 28) - 1
CODE_MIN = -32768
CODE_MAX = 32767
LLR_STEPS_PER_UNIT = 4
CLIP_DEFAULT = 64
CLIP_MAX = 127
QAM_BITS = {4: 2, 16: 4, 64: 6, 256: 8}
FLAG_BUDGET_EXHAUSTED = 1
FLAG_APRIORI = 2
APRI_MIN = -128
APRI_MAX = 127


@dataclasses.dataclass
class Job:
    orders: tuple
    group: int
    nvar: int
    clip: int
    channels: np.ndarray
    received: np.ndarray
    group_of: np.ndarray
    apriori: np.ndarray = None

    @property
    def flagged(self):
        return self.apriori is not None

    @property
    def layers(self):
        return len(self.orders)

    @property
    def bits(self):
        return sum(QAM_BITS[order] for order in self.orders)

    @property
    def count(self):
        return len(self.received)


# 3gpp ts 38.211 mapping


def pam_amplitude(bits):
    bits = np.asarray(bits, dtype=np.int64)
    depth = bits.shape[-1]
    inner = np.ones(bits.shape[:-1], dtype=np.int64)
    for i in range(depth - 1, 0, -1):
        inner = (1 << (depth - i)) - (1 - 2 * bits[..., i]) * inner
    return (1 - 2 * bits[..., 0]) * inner


def modulate(bits, order):
    bits = np.asarray(bits)
    scale = np.sqrt(2.0 * (order - 1) / 3.0)
    return (pam_amplitude(bits[..., 0::2]) + 1j * pam_amplitude(bits[..., 1::2])) / scale


def symbol_bits(order):
    width = QAM_BITS[order]
    index = np.arange(order)
    return ((index[:, None] >> (width - 1 - np.arange(width))) & 1).astype(np.uint8)


def constellation(order):
    return modulate(symbol_bits(order), order)


def demodulate(symbols, order):
    points = constellation(order)
    nearest = np.abs(np.asarray(symbols)[..., None] - points).argmin(axis=-1)
    return symbol_bits(order)[nearest]


# quantization


def round_away(values):
    return np.sign(values) * np.floor(np.abs(values) + 0.5)


def quantize(values):
    scale = float(1 << SAMPLE_FRAC_BITS)

    def part(x):
        return np.clip(round_away(x * scale), CODE_MIN, CODE_MAX)

    return part(values.real) + 1j * part(values.imag)


def noise_variance(snr_db):
    return 10.0 ** (-snr_db / 10.0)


def nvar_code(sigma2):
    return int(min(NVAR_MAX, max(1, np.floor(sigma2 * (1 << NVAR_FRAC_BITS) + 0.5))))


def to_float(codes):
    return np.asarray(codes) / float(1 << SAMPLE_FRAC_BITS)


def nvar_float(nvar):
    return nvar / float(1 << NVAR_FRAC_BITS)


# stimulus


def generate(orders, snr_db, count, seed, group, clip=CLIP_DEFAULT):
    rng = np.random.default_rng(seed)
    orders = tuple(orders)
    layers = len(orders)
    sigma2 = noise_variance(snr_db)
    groups = -(-count // group)
    channels = np.empty((groups, PORTS, layers), dtype=complex)
    received = np.empty((count, PORTS), dtype=complex)
    sent = np.empty((count, sum(QAM_BITS[order] for order in orders)), dtype=np.uint8)

    for g in range(groups):
        first = g * group
        size = min(group, count - first)
        h = (rng.standard_normal((PORTS, layers)) + 1j * rng.standard_normal((PORTS, layers))) / np.sqrt(2.0)
        bits = rng.integers(0, 2, size=(size, sent.shape[1]), dtype=np.uint8)
        symbols = np.empty((size, layers), dtype=complex)
        offset = 0
        for layer, order in enumerate(orders):
            width = QAM_BITS[order]
            symbols[:, layer] = modulate(bits[:, offset:offset + width], order)
            offset += width
        noise = rng.standard_normal((size, PORTS)) + 1j * rng.standard_normal((size, PORTS))
        y = symbols @ h.T + noise * np.sqrt(sigma2 / 2.0)
        channels[g] = quantize(h)
        received[first:first + size] = quantize(y)
        sent[first:first + size] = bits

    job = Job(orders, group, nvar_code(sigma2), clip, channels, received,
              np.arange(count) // group)
    return job, sent


# a-priori llrs


# bytes of La = mu (1 - 2c) + w, where w has variance 2 mu = sigma_a^2
def consistent_apriori(sent, sigma_a, rng):
    mu = sigma_a ** 2 / 2.0
    la = mu * (1.0 - 2.0 * np.asarray(sent, dtype=float)) + sigma_a * rng.standard_normal(np.shape(sent))
    return np.clip(round_away(LLR_STEPS_PER_UNIT * la), APRI_MIN, APRI_MAX).astype(np.int64)


# mutual information between a bit and its consistent Gaussian llr
def mutual_information(sigma_a, points=20001):
    mu = sigma_a ** 2 / 2.0
    x = np.linspace(mu - 12.0 * sigma_a, mu + 12.0 * sigma_a, points)
    density = np.exp(-(x - mu) ** 2 / (2.0 * sigma_a ** 2)) / np.sqrt(2.0 * np.pi * sigma_a ** 2)
    return 1.0 - np.trapezoid(density * np.logaddexp(0.0, -x) / np.log(2.0), x)


# La in natural log units, zero for an unflagged job
def apriori_llr(job, elements):
    if not job.flagged:
        return np.zeros((len(elements), job.bits))
    return job.apriori[elements] / float(LLR_STEPS_PER_UNIT)


# exhaustive max-log detection


def hypothesis_energy(h, orders):
    gram = h.conj().T @ h
    layers = len(orders)
    points = [constellation(order) for order in orders]

    def along(values, axes):
        shape = [1] * layers
        for axis, size in zip(axes, values.shape):
            shape[axis] = size
        return values.reshape(shape)

    energy = np.zeros([len(p) for p in points])
    for l in range(layers):
        energy = energy + along(gram[l, l].real * np.abs(points[l]) ** 2, [l])
        for m in range(l + 1, layers):
            cross = 2.0 * (points[l].conj()[:, None] * gram[l, m] * points[m][None, :]).real
            energy = energy + along(cross, [l, m])
    return energy


def _outer_sum(parts):
    total = parts[0]
    for part in parts[1:]:
        total = total[..., None] + part.reshape(part.shape[:1] + (1,) * (total.ndim - 1) + part.shape[1:])
    return total


def max_log(job, batch=32):
    orders = job.orders
    layers = job.layers
    points = [constellation(order) for order in orders]
    tables = [symbol_bits(order) for order in orders]
    sigma2 = nvar_float(job.nvar)
    llr = np.empty((job.count, job.bits))
    ml_bits = np.empty((job.count, job.bits), dtype=np.uint8)
    ml_metric = np.empty(job.count)
    split = (layers + 1) // 2
    head = tuple(range(1, split + 1))
    tail = tuple(range(split + 1, layers + 1))

    for g in np.unique(job.group_of):
        h = to_float(job.channels[g])
        energy = hypothesis_energy(h, orders)
        members = np.flatnonzero(job.group_of == g)
        for start in range(0, len(members), batch):
            chunk = members[start:start + batch]
            count = len(chunk)
            y = to_float(job.received[chunk])
            z = y @ h.conj()

            # metric less the constant |y|^2, built from two half-tree linear terms; a bit that
            # disagrees with the sign of its a-priori llr adds |La| sigma^2 to the symbol's term
            linear = [-2.0 * (points[l].conj()[None, :] * z[:, l, None]).real for l in range(layers)]
            prior = apriori_llr(job, chunk)
            offset = 0
            for l in range(layers):
                la = prior[:, offset:offset + tables[l].shape[1]]
                disagree = tables[l][None, :, :] != (la < 0)[:, None, :]
                linear[l] = linear[l] + sigma2 * np.sum(disagree * np.abs(la)[:, None, :], axis=2)
                offset += tables[l].shape[1]
            metric = _outer_sum(linear[:split])
            if tail:
                metric = metric.reshape(metric.shape + (1,) * len(tail)) + \
                    _outer_sum(linear[split:]).reshape((count,) + (1,) * split + energy.shape[split:])
            metric += energy

            # minima per half tree, then per layer
            head_min = metric.min(axis=tail) if tail else metric
            tail_min = metric.min(axis=head) if tail else None
            per_layer = []
            for l in range(layers):
                source, axis = (head_min, l + 1) if l < split else (tail_min, l - split + 1)
                others = tuple(a for a in range(1, source.ndim) if a != axis)
                per_layer.append(source.min(axis=others) if others else source)

            # lexicographically first ml hypothesis
            rows = np.arange(count)
            head_best = np.unravel_index(head_min.reshape(count, -1).argmin(axis=1), energy.shape[:split])
            symbols = list(head_best)
            if tail:
                slices = metric[(rows,) + tuple(head_best)].reshape(count, -1)
                symbols += list(np.unravel_index(slices.argmin(axis=1), energy.shape[split:]))
            best = head_min.reshape(count, -1).min(axis=1)
            ml_metric[chunk] = best + np.sum(np.abs(y) ** 2, axis=1)

            offset = 0
            for l in range(layers):
                table = tables[l]
                for k in range(table.shape[1]):
                    one = table[:, k] == 1
                    llr[chunk, offset + k] = (per_layer[l][:, one].min(axis=1)
                                              - per_layer[l][:, ~one].min(axis=1)) / sigma2
                ml_bits[chunk, offset:offset + table.shape[1]] = table[symbols[l]]
                offset += table.shape[1]

    return llr, ml_bits, ml_metric


def llr_codes(llr, ml_bits, clip):
    magnitude = np.minimum(clip, np.floor(np.abs(llr) * LLR_STEPS_PER_UNIT + 0.5)).astype(np.int64)
    return np.where(ml_bits == 0, magnitude, -magnitude)


def extrinsic(job, llr):
    return llr - apriori_llr(job, np.arange(job.count))


def extrinsic_codes(le, clip):
    magnitude = np.minimum(clip, np.floor(np.abs(le) * LLR_STEPS_PER_UNIT + 0.5)).astype(np.int64)
    return np.where(le < 0, -magnitude, magnitude)


# sorted mmse qr


def augmented(h, sigma2):
    layers = h.shape[1]
    return np.vstack([h, np.sqrt(sigma2) * np.eye(layers)]).astype(complex)


def sorted_mmse_qr(h, sigma2):
    residual = augmented(h, sigma2)
    rows, layers = residual.shape
    remaining = list(range(layers))
    order = []
    q = np.zeros((rows, layers), dtype=complex)
    coupling = np.zeros((layers, layers), dtype=complex)

    for k in range(layers):
        norms = np.sum(np.abs(residual[:, remaining]) ** 2, axis=0)
        least = int(np.argmin(norms))
        pick = remaining.pop(least)
        order.append(pick)
        diagonal = np.sqrt(norms[least])
        coupling[k, pick] = diagonal
        q[:, k] = residual[:, pick] / diagonal
        for j in remaining:
            coupling[k, j] = q[:, k].conj() @ residual[:, j]
            residual[:, j] -= coupling[k, j] * q[:, k]

    order = np.array(order)
    return order, q, coupling[:, order]


def check_qr(h, sigma2, order, q, r, tolerance=1e-9):
    import scipy.linalg

    target = augmented(h, sigma2)[:, order]
    scale = max(1.0, np.linalg.norm(target))
    q_ref, r_ref = scipy.linalg.qr(target, mode="economic")
    phase = np.diag(r_ref) / np.abs(np.diag(r_ref))
    r_ref = phase.conj()[:, None] * r_ref
    errors = {
        "r": np.max(np.abs(r - r_ref)) / scale,
        "orthonormal": np.max(np.abs(q.conj().T @ q - np.eye(len(order)))),
        "product": np.max(np.abs(q @ r - target)) / scale,
        "lower": np.max(np.abs(np.tril(r, -1)), initial=0.0) / scale,
        "diagonal": np.max(np.abs(np.diag(r).imag)) / scale,
    }
    positive = bool(np.all(np.diag(r).real > 0))
    return positive and all(value <= tolerance for value in errors.values()), errors


def tree_metric(q, r, order, sigma2, orders, y, x):
    rotated = q[:PORTS].conj().T @ y
    metric = np.sum(np.abs(rotated - r @ x[order]) ** 2)
    for layer in order:
        peak = np.max(np.abs(constellation(orders[layer]).real))
        metric += sigma2 * (2 * peak ** 2 - abs(x[layer]) ** 2)
    return metric


# case and result files


def _pairs(values):
    flat = np.asarray(values).ravel()
    out = np.empty(2 * flat.size, dtype=np.int64)
    out[0::2] = flat.real
    out[1::2] = flat.imag
    return " ".join(map(str, out))


def _complex(tokens, count):
    values = np.array(tokens, dtype=np.int64)
    if values.size != 2 * count:
        raise ValueError(f"expected {2 * count} integers, got {values.size}")
    return values[0::2] + 1j * values[1::2]


def write_cases(path, jobs, comments=()):
    with open(path, "w") as out:
        for line in comments:
            out.write(f"# {line}\n")
        for job in jobs:
            out.write(f"job {job.layers} {job.group} {job.nvar} {job.clip} "
                      + " ".join(map(str, job.orders)) + "\n")
            current = -1
            for e in range(job.count):
                g = job.group_of[e]
                if g != current:
                    out.write("chan " + _pairs(job.channels[g].T) + "\n")
                    current = g
                if job.flagged:
                    out.write("apri " + " ".join(map(str, job.apriori[e])) + "\n")
                out.write("elem " + _pairs(job.received[e]) + "\n")


def read_cases(path):
    jobs = []
    header = None
    pending = None

    def close():
        if header is not None:
            layers, group, nvar, clip, orders, channels, received, group_of, apriori = header
            flagged = len(apriori) > 0
            if flagged and len(apriori) != len(received):
                raise ValueError(f"{path}: a job with apri records needs one before every elem")
            jobs.append(Job(orders, group, nvar, clip, np.array(channels).reshape(-1, PORTS, layers),
                            np.array(received).reshape(-1, PORTS), np.array(group_of, dtype=np.int64),
                            np.array(apriori, dtype=np.int64).reshape(-1, sum(QAM_BITS[o] for o in orders))
                            if flagged else None))

    with open(path) as source:
        for number, line in enumerate(source, 1):
            tokens = line.split()
            if not tokens or tokens[0].startswith("#"):
                continue
            try:
                if tokens[0] == "job":
                    if pending is not None:
                        raise ValueError("apri without its elem")
                    close()
                    layers, group, nvar, clip = map(int, tokens[1:5])
                    orders = tuple(map(int, tokens[5:]))
                    if len(orders) != layers or any(o not in QAM_BITS for o in orders):
                        raise ValueError("bad qam orders")
                    header = (layers, group, nvar, clip, orders, [], [], [], [])
                elif tokens[0] == "chan":
                    layers = header[0]
                    header[5].append(_complex(tokens[1:], PORTS * layers).reshape(layers, PORTS).T)
                elif tokens[0] == "apri":
                    bits = sum(QAM_BITS[o] for o in header[4])
                    values = np.array(tokens[1:], dtype=np.int64)
                    if values.size != bits or np.any(values < APRI_MIN) or np.any(values > APRI_MAX):
                        raise ValueError(f"expected {bits} a-priori bytes from {APRI_MIN} to {APRI_MAX}")
                    if pending is not None:
                        raise ValueError("two apri records for one elem")
                    pending = values
                elif tokens[0] == "elem":
                    if not header[5]:
                        raise ValueError("elem before chan")
                    if header[6] and (pending is not None) != bool(header[8]):
                        raise ValueError("every elem of a job has an apri record, or none has")
                    header[6].append(_complex(tokens[1:], PORTS))
                    header[7].append(len(header[5]) - 1)
                    if pending is not None:
                        header[8].append(pending)
                        pending = None
                else:
                    raise ValueError(f"unknown record {tokens[0]}")
            except (ValueError, TypeError, IndexError) as error:
                raise ValueError(f"{path}:{number}: {error}") from None
    if pending is not None:
        raise ValueError(f"{path}: apri without its elem")
    close()
    return jobs


def write_results(path, codes, flags, nodes, hard=None):
    with open(path, "w") as out:
        for e in range(len(codes)):
            bits = "-" if hard is None else "".join(map(str, hard[e]))
            out.write(f"res {e} {flags[e]} {nodes[e]} {bits} " + " ".join(map(str, codes[e])) + "\n")


def read_results(path):
    rows = []
    with open(path) as source:
        for number, line in enumerate(source, 1):
            tokens = line.split()
            if not tokens or tokens[0].startswith("#"):
                continue
            try:
                if tokens[0] != "res" or len(tokens) < 6:
                    raise ValueError("bad result record")
                if tokens[4] != "-" and set(tokens[4]) - {"0", "1"}:
                    raise ValueError("hard bits must be 0 and 1")
                hard = None if tokens[4] == "-" else np.array([int(c) for c in tokens[4]], dtype=np.uint8)
                nodes = None if tokens[3] == "-" else int(tokens[3])
                rows.append((int(tokens[1]), int(tokens[2]), nodes, hard, np.array(tokens[5:], dtype=np.int64)))
            except (ValueError, TypeError, OverflowError) as error:
                raise ValueError(f"{path}:{number}: {error}") from None
    return rows
