import json
import os
from collections import deque

import numpy as np

PARAM = 0
SHIFT = 1
GEN = 2
DENSE = 3

SLOTS = 8
MAX_MB = 6
MAX_NB = 72
DEFAULT_LIMIT = 8
NFIX_MAX = 8
GEN_WORDS = 14
GEN_STRIDE = 16
DENSE_WORDS = 3
TAB_SIZE = 4096
PARAM_WORDS = 8 + NFIX_MAX
BEAT_LLRS = 64
ENC_BEAT_BITS = 128


def bits_to_hex(bits):
    bits = np.asarray(bits, dtype=np.uint8).ravel()
    if bits.size == 0:
        return "-"
    pad = (-bits.size) % 4
    if pad:
        bits = np.concatenate([bits, np.zeros(pad, np.uint8)])
    nibbles = bits.reshape(-1, 4) @ np.array([1, 2, 4, 8])
    return "".join("0123456789abcdef"[v] for v in nibbles[::-1])


def hex_to_bits(text, nbits):
    if text == "-":
        text = ""
    value = int(text, 16) if text else 0
    if nbits and value >> nbits:
        raise ValueError("hex value wider than %d bits" % nbits)
    raw = value.to_bytes((nbits + 7) // 8, "little")
    return np.unpackbits(np.frombuffer(raw, np.uint8), bitorder="little")[:nbits]


def hex_to_llrs(text, count):
    raw = bytes.fromhex(text.rjust(2 * count, "0"))
    if len(raw) != count:
        raise ValueError("llr hex holds %d bytes, expected %d" % (len(raw), count))
    return np.frombuffer(raw[::-1], np.int8).astype(np.int32)


def msg_max(msg_w):
    return (1 << (msg_w - 1)) - 1


def requantize(llrs, shift, msg_w):
    limit = msg_max(msg_w)
    half = (1 << (shift - 1)) if shift > 0 else 0
    return np.clip((np.asarray(llrs, np.int32) + half) >> shift, -limit, limit)


def in_range(region, index, lanes):
    if region == PARAM:
        return index < 8 + NFIX_MAX
    if region == SHIFT:
        return (index >> 7) < MAX_MB and (index & 127) < MAX_NB
    if region == GEN:
        return (index >> 4) < lanes and (index & 15) < GEN_WORDS
    if region == DENSE:
        word = index & 3
        return (index >> 5) < NFIX_MAX and ((index >> 2) & 7) < MAX_MB and word < DENSE_WORDS and 32 * word < lanes
    return False


class Params:
    def __init__(self, words):
        self.z = int(words[0]) & 0x7F
        self.nb = (int(words[0]) >> 8) & 0x7F
        self.mb = (int(words[0]) >> 16) & 0x7
        self.k_split = int(words[1]) & 0xF
        self.k_full = (int(words[1]) >> 4) & 0xF
        self.full_default = (int(words[1]) >> 8) & 1
        self.llr_shift = (int(words[1]) >> 12) & 0x7
        self.n_short = int(words[2]) & 0x1FFF
        self.q = (int(words[2]) >> 16) & 0x7F
        self.nfix = int(words[3]) & 0xF
        self.d_split = int(words[4]) & 0x1F
        self.d_full = (int(words[4]) >> 8) & 0x1F
        self.approx_default = (int(words[4]) >> 16) & 1
        self.fpos = [((int(words[8 + f]) >> 8) & 0x7, int(words[8 + f]) & 0x7F) for f in range(NFIX_MAX)]

    def valid(self, lanes, parts):
        if self.z < 2 or self.z > lanes:
            return False
        if self.nb < 2 * parts or self.nb > MAX_NB:
            return False
        if self.mb < 1 or self.mb > MAX_MB or self.mb >= self.nb:
            return False
        if not (1 <= self.k_split <= 8 and 1 <= self.k_full <= 8):
            return False
        if self.q >= self.z:
            return False
        if self.n_short >= (self.nb - self.mb) * (self.z - self.q):
            return False
        if self.nfix > NFIX_MAX:
            return False
        for col, lane in self.fpos[: self.nfix]:
            if col >= self.mb or lane >= self.z:
                return False
        return True


class Code:
    """One committed bank: parameters, H and encoder data, with decoder layouts cached per P."""

    def __init__(self, params, shifts, gen_words, dense_words):
        p = params
        self.params = p
        self.z, self.nb, self.mb = p.z, p.nb, p.mb
        self.kb = p.nb - p.mb
        self.n = p.nb * p.z
        self.k_split, self.k_full = p.k_split, p.k_full
        self.full_default = bool(p.full_default)
        self.d_split, self.d_full = p.d_split, p.d_full
        self.approx_default = bool(p.approx_default)
        self.llr_shift = p.llr_shift
        self.n_short, self.q = p.n_short, p.q
        self.fpos = list(p.fpos[: p.nfix])
        self.nfix = p.nfix
        z, kb = self.z, self.kb

        # the block does not check shifts against Z, so the model wraps them
        self.shifts = (np.asarray(shifts, np.int64)[: p.mb, : p.nb] & 0x7F) % z

        # shortened and punctured positions
        short = np.zeros(self.n, bool)
        punct = np.zeros(self.n, bool)
        keep = z - p.q
        for j in range(kb):
            sh = min(keep, max(0, p.n_short - j * keep))
            short[j * z : j * z + sh] = True
            punct[j * z + keep : (j + 1) * z] = True
        self.short = short
        self.punct = punct
        self.fbits = np.array([(kb + col) * z + lane for col, lane in self.fpos], np.int64)
        info = np.arange(kb * z)
        self.info_positions = np.concatenate([info[~short[: kb * z]], self.fbits]).astype(np.int64)
        self.tx_positions = np.flatnonzero(~short & ~punct)
        self.kout = self.info_positions.size
        self.t = self.tx_positions.size

        # circulant generator g(j,m)[t] and dense rows
        gen = np.zeros((kb, p.mb, z), np.uint8)
        words = np.asarray(gen_words, np.uint64).reshape(-1, GEN_STRIDE)
        for j in range(kb):
            for m in range(p.mb):
                bit = j * MAX_MB + m
                gen[j, m] = (words[:z, bit >> 5] >> np.uint64(bit & 31)) & np.uint64(1)
        self.gen = gen
        dense = np.zeros((self.nfix, p.mb, z), np.uint8)
        dwords = np.asarray(dense_words, np.uint64)
        for f in range(self.nfix):
            for m in range(p.mb):
                for lane in range(z):
                    word = dwords[f * 32 + m * 4 + (lane >> 5)]
                    dense[f, m, lane] = (word >> np.uint64(lane & 31)) & np.uint64(1)
        self.dense = dense
        self._gmat = None
        self._layouts = {}

        # row-order bit index of every edge, used by the syndrome
        lanes = np.arange(z)
        cols = np.arange(p.nb)
        self.row_bits = cols[None, None, :] * z + (lanes[None, :, None] + self.shifts[:, None, :]) % z

    def syndrome_ok(self, hd):
        hd = np.asarray(hd, np.uint8)
        return not np.any(hd[..., self.row_bits].sum(-1) & 1)

    # encoder
    def gen_matrix(self):
        if self._gmat is None:
            z = self.z
            diff = (np.arange(z)[:, None] - np.arange(z)[None, :]) % z
            mat = self.gen[:, :, diff]
            self._gmat = mat.transpose(1, 2, 0, 3).reshape(self.mb * z, self.kb * z)
        return self._gmat

    def encode(self, info):
        """Codeword c (position order) for information bits in information order, by the table."""
        info = np.asarray(info, np.uint8)
        batch = info.ndim == 2
        info = np.atleast_2d(info)
        frames = info.shape[0]
        nblock = self.kb * self.z
        c = np.zeros((frames, self.n), np.uint8)
        c[:, self.info_positions[: self.kout - self.nfix]] = info[:, : self.kout - self.nfix]
        gmat = self.gen_matrix().astype(np.float32)
        parity = (c[:, :nblock].astype(np.float32) @ gmat.T).astype(np.int64) & 1
        parity = parity.astype(np.uint8)
        if self.nfix:
            fidx = self.fbits - nblock
            differ = parity[:, fidx] ^ info[:, self.kout - self.nfix :]
            dense = self.dense.reshape(self.nfix, -1)
            parity ^= ((differ.astype(np.float32) @ dense.astype(np.float32)).astype(np.int64) & 1).astype(np.uint8)
        c[:, nblock:] = parity
        return c if batch else c[0]

    # decoder layout for P partitions, row order with columns grouped by partition
    def layout(self, parts):
        if parts in self._layouts:
            return self._layouts[parts]
        z, nb, mb, n = self.z, self.nb, self.mb, self.n
        cslots = -(-nb // parts)
        cpad = cslots * parts
        part = np.repeat(np.arange(parts), cslots)
        slot = np.tile(np.arange(cslots), parts)
        col = slot * parts + part
        real = col < nb
        gather = np.full((mb, z, cpad), n, np.int64)
        gather[:, :, real] = self.row_bits[:, :, col[real]]
        gflat = (np.arange(mb)[:, None, None] * (n + 1) + gather).ravel()
        inverse = np.empty((mb, n), np.int64)
        pos = np.arange(z * cpad).reshape(z, cpad)
        for i in range(mb):
            inverse[i, gather[i][:, real].ravel()] = i * z * cpad + pos[:, real].ravel()
        lay = {
            "cslots": cslots,
            "cpad": cpad,
            "gather": gather,
            "gflat": gflat,
            "inverse": inverse.ravel(),
            "slot": slot.reshape(parts, cslots),
            "col": col,
            "real": real,
        }
        self._layouts[parts] = lay
        return lay


def _minima(mag, position, big, fixed):
    """min1, the position of its first occurrence, and min2 along the last axis."""
    if fixed:
        key = mag.astype(np.int16) * 128 + position.astype(np.int16)
        first = key.min(-1)
        min1 = (first >> 7).astype(mag.dtype)
        idx = first & 127
    else:
        idx = mag.argmin(-1)
        min1 = np.take_along_axis(mag, idx[..., None], -1)[..., 0]
    min2 = np.where(position == idx[..., None], big, mag).min(-1)
    return min1, min2, idx


def _approx_minima(magr, parts, cslots, top, d, full):
    """Row state of the approximate check node: min1 and idx tracked, min2 formed from min1.

    magr is (..., cpad) in partition-major order. Returns min1, min2 and idx in the layout the
    exact path uses: per partition (slot index) in split mode, per row (layout position) in full mode.
    """
    split = magr.reshape(magr.shape[:-1] + (parts, cslots)).astype(np.int32)
    key = split * 128 + np.arange(cslots)
    first = key.min(-1)
    pmin1 = first >> 7
    pidx = first & 127
    offered = np.minimum(pmin1 + d, top)
    if not full:
        return pmin1.astype(magr.dtype), offered.astype(magr.dtype), pidx

    # merge: the owner is the partition holding the first edge of the smallest magnitude in
    # block column order, and every other partition offers its own min1
    column = pidx * parts + np.arange(parts)
    owner = (pmin1 * 128 + column).argmin(-1)
    gmin1 = np.take_along_axis(pmin1, owner[..., None], -1)[..., 0]
    others = np.where(np.arange(parts) == owner[..., None], top + 1, pmin1).min(-1)
    own = np.take_along_axis(offered, owner[..., None], -1)[..., 0]
    gmin2 = np.minimum(others, own)
    idx = owner * cslots + np.take_along_axis(pidx, owner[..., None], -1)[..., 0]
    return gmin1.astype(magr.dtype), gmin2.astype(magr.dtype), idx


def decode(code, lam, parts, msg_w, k, full, limit, early, fixed=True, approx=False, offset=0):
    """Split-Row (or full) normalized min-sum, flooding, one or many frames.

    lam is (frames, n). Returns hard decisions (frames, n), iterations and syndrome pass.
    With approx the second minimum is min(min1 + offset, M), in fixed point only.
    """
    if approx and not fixed:
        raise ValueError("the approximate check node is defined in fixed point only")
    lam = np.atleast_2d(lam)
    frames, n = lam.shape
    z, mb = code.z, code.mb
    lay = code.layout(parts)
    cslots, cpad = lay["cslots"], lay["cpad"]
    if fixed:
        top = msg_max(msg_w)
        big = top + 1
        dtype = np.int16
    else:
        top = 1e9
        big = np.inf
        dtype = np.float64
    lam = lam.astype(dtype)
    short = code.short
    has_short = bool(short.any())
    if has_short:
        lam[:, short] = top

    out_hd = np.zeros((frames, n), np.uint8)
    out_iters = np.zeros(frames, np.int64)
    out_pass = np.zeros(frames, bool)
    active = np.arange(frames)
    real = lay["real"]
    slot_grid = lay["slot"]
    # tie order of the exact full-mode minimum is free, because a tie makes min1 equal min2
    col_grid = np.arange(cpad)

    min1 = min2 = idx = tot = sign_row = None
    for it in range(1, limit + 1):
        count = active.size
        if it == 1:
            app = lam.copy()
            alpha = None
        else:
            if full:
                mag = np.where(col_grid == idx[..., None], min2[..., None], min1[..., None])
            else:
                mag = np.where(slot_grid == idx[..., None], min2[..., None], min1[..., None])
                mag = mag.reshape(count, mb, z, cpad)
            if fixed:
                mag = (mag * k + 4) >> 3
            else:
                mag = mag * (k / 8.0)
            neg = tot[..., None] ^ sign_row
            arow = np.where(neg, -mag, mag)
            alpha = np.take(arow.reshape(count, -1), lay["inverse"], axis=1).reshape(count, mb, n)
            app = lam + alpha.sum(1, dtype=dtype)
        hd = app < 0
        if has_short:
            hd[:, short] = False
        ext = np.empty((count, mb, n + 1), dtype)
        if alpha is None:
            ext[:, :, :n] = app[:, None, :]
        else:
            np.subtract(app[:, None, :], alpha, out=ext[:, :, :n])
        if fixed:
            np.clip(ext, -top, top, out=ext)
        ext[:, :, n] = big
        if has_short:
            ext[:, :, :n][:, :, short] = top
        brow = np.take(ext.reshape(count, -1), lay["gflat"], axis=1).reshape(count, mb, z, cpad)
        sign_row = brow < 0
        magr = np.abs(brow)
        tot = (np.count_nonzero(sign_row, axis=-1) & 1).astype(bool)

        hext = np.zeros((count, n + 1), np.uint8)
        hext[:, :n] = hd
        parity = np.take(hext, lay["gather"].ravel(), axis=1).reshape(count, mb * z, cpad).sum(-1, dtype=np.int32) & 1
        ok = ~parity.any(1)

        if approx:
            min1, min2, idx = _approx_minima(magr, parts, cslots, top, offset, full)
        elif full:
            min1, min2, idx = _minima(magr, col_grid, big, fixed)
        else:
            split = magr.reshape(count, mb, z, parts, cslots)
            min1, min2, idx = _minima(split, slot_grid[0], big, fixed)

        stop = (ok & early) | (it == limit)
        if stop.any():
            rows = active[stop]
            out_hd[rows] = hd[stop]
            out_iters[rows] = it
            out_pass[rows] = ok[stop]
            keep = ~stop
            active = active[keep]
            if active.size == 0:
                break
            lam = lam[keep]
            min1, min2, idx, tot, sign_row = min1[keep], min2[keep], idx[keep], tot[keep], sign_row[keep]
    return out_hd, out_iters, out_pass


class Bank:
    def __init__(self):
        self.words = np.zeros((4, TAB_SIZE), np.uint32)
        self.written = np.zeros(PARAM_WORDS, bool)
        self.valid = False
        self.refs = 0
        self.code = None


class Job:
    def __init__(self, tag, reject, bank=None, limit=0, full=False, early=False, cpl=False, approx=False):
        self.tag = tag
        self.reject = reject
        self.bank = bank
        self.limit = limit
        self.full = full
        self.early = early
        self.cpl = cpl
        self.approx = approx


def cpl_word(iters=0, passed=False, reject=False, short=False, long=False, tag=0, flips=0):
    return (
        (iters & 0x1F)
        | (int(passed) << 6)
        | (int(reject) << 7)
        | (int(short) << 8)
        | (int(long) << 9)
        | ((tag & 0xFFFF) << 16)
        | ((flips & 0xFFFF) << 32)
    )


class ModelError(Exception):
    pass


class Block:
    """Transaction-level model of the block as seen at its ports."""

    def __init__(self, lanes=80, parts=4, msg_w=5):
        self.lanes = lanes
        self.parts = parts
        self.msg_w = msg_w
        self.reset()

    def reset(self):
        self.slots = [[Bank(), Bank()] for _ in range(SLOTS)]
        self.active = [0] * SLOTS
        self.iter_limit = DEFAULT_LIMIT
        self.queue = deque()
        self.output = deque()
        self.enc_open = None
        self.enc_queue = deque()

    # code table
    def shadow(self, slot):
        return self.slots[slot][1 - self.active[slot]]

    def active_bank(self, slot):
        return self.slots[slot][self.active[slot]]

    def tab_write(self, slot, region, index, data):
        bank = self.shadow(slot)
        if bank.refs > 0 or not in_range(region, index, self.lanes):
            return False
        if region == SHIFT and (data & 0x7F) >= self.lanes:
            return False
        bank.words[region, index] = data & 0xFFFFFFFF
        if region == PARAM:
            bank.written[index] = True
        bank.valid = False
        bank.code = None
        return True

    @staticmethod
    def params_written(bank):
        """True when words 0 to 3 and the list words below |F| were written since reset."""
        if not bank.written[:4].all():
            return False
        nfix = min(int(bank.words[PARAM, 3]) & 0xF, NFIX_MAX)
        return bool(bank.written[8 : 8 + nfix].all())

    def commit(self, slot):
        bank = self.shadow(slot)
        if not self.params_written(bank):
            return False
        params = Params(bank.words[PARAM, :PARAM_WORDS])
        if not params.valid(self.lanes, self.parts):
            return False
        if bank.code is None:
            shifts = bank.words[SHIFT, : MAX_MB * 128].reshape(MAX_MB, 128)[:, :MAX_NB]
            bank.code = Code(params, shifts, bank.words[GEN, : 128 * GEN_STRIDE], bank.words[DENSE, :256])
        bank.valid = True
        self.active[slot] ^= 1
        return True

    def set_limit(self, value):
        value &= 0x1F
        if value == 0:
            return False
        self.iter_limit = value
        return True

    # jobs
    def push(self, desc):
        slot = desc & 0x7
        limit = (desc >> 3) & 0x1F
        mode = (desc >> 8) & 0x3
        early = bool((desc >> 10) & 1)
        cpl = bool((desc >> 11) & 1)
        check = (desc >> 12) & 0x3
        tag = (desc >> 16) & 0xFFFF
        bank = self.active_bank(slot)
        if not bank.valid or mode == 3 or check == 3:
            job = Job(tag, True, cpl=cpl)
        else:
            bank.refs += 1
            full = mode == 2 or (mode == 0 and bank.code.full_default)
            approx = check == 2 or (check == 0 and bank.code.approx_default)
            job = Job(tag, False, bank, limit or self.iter_limit, full, early, cpl, approx)
        self.queue.append(job)
        return job.reject

    def frame_lambda(self, code, llrs):
        beats = -(-len(llrs) // BEAT_LLRS)
        expected = -(-code.t // BEAT_LLRS)
        x = np.zeros(code.t, np.int32)
        take = min(code.t, len(llrs))
        x[:take] = llrs[:take]
        lam = np.zeros(code.n, np.int32)
        lam[code.tx_positions] = requantize(x, code.llr_shift, self.msg_w)
        lam[code.short] = msg_max(self.msg_w)
        return lam, beats < expected, beats > expected

    def frame(self, llrs):
        """Pairs an LLR frame with the oldest job still waiting for one; returns (job, user, bits)."""
        if not self.queue:
            raise ModelError("frame with no job queued")
        job = self.queue.popleft()
        self.output.append(job)
        if job.reject:
            return job, cpl_word(reject=True, tag=job.tag), np.zeros(0, np.uint8)
        code = job.bank.code
        lam, short, long = self.frame_lambda(code, llrs)
        k = code.k_full if job.full else code.k_split
        offset = code.d_full if job.full else code.d_split
        hd, iters, passed = decode(code, lam[None, :], self.parts, self.msg_w, k, job.full, job.limit, job.early,
                                   approx=job.approx, offset=offset)
        hd = hd[0]
        flips = int(np.count_nonzero(hd != (lam < 0)))
        user = cpl_word(int(iters[0]), bool(passed[0]), False, short, long, job.tag, flips)
        return job, user, hd[code.info_positions]

    def done(self, tag):
        for pos, job in enumerate(self.output):
            if job.tag == tag:
                del self.output[pos]
                if job.bank is not None:
                    job.bank.refs -= 1
                return
        raise ModelError("done for tag %d with no job delivered" % tag)

    # encoder stream: a codeword binds its bank at its first beat and frees it at its last output beat
    def enc_start(self, slot):
        bank = self.active_bank(slot)
        self.enc_open = bank if bank.valid else None
        if self.enc_open is None:
            return False
        bank.refs += 1
        return True

    def enc_data(self, bits, beats):
        """Transmitted bits of the open codeword and its length flag, from the beats as sent."""
        bank = self.enc_open
        if bank is None:
            raise ModelError("encoder data with no codeword open")
        self.enc_open = None
        code = bank.code
        info = np.zeros(code.kout, np.uint8)
        take = min(code.kout, len(bits))
        info[:take] = bits[:take]
        self.enc_queue.append(bank)
        wrong = beats != -(-code.kout // ENC_BEAT_BITS)
        return wrong, code.encode(info)[code.tx_positions]

    def enc_done(self):
        if not self.enc_queue:
            raise ModelError("encoder codeword out with none pending")
        self.enc_queue.popleft().refs -= 1

    def code_of(self, slot):
        bank = self.active_bank(slot)
        if not bank.valid:
            raise ModelError("slot %d has no valid active bank" % slot)
        return bank.code


def image_words(case, overrides=None):
    """Table writes (region, index, data) that load a code case into a shadow bank."""
    fields = dict(case)
    fields.update(overrides or {})
    z, nb, mb = fields["z"], fields["nb"], fields["mb"]
    fpos = case["fpos"]
    nfix = fields.get("nfix", len(fpos))
    mode = fields["mode"]
    if isinstance(mode, str):
        mode = 1 if mode == "full" else 0
    writes = [
        (PARAM, 0, (z & 0x7F) | ((nb & 0x7F) << 8) | ((mb & 0x7) << 16)),
        (PARAM, 1, (fields["k_split"] & 0xF) | ((fields["k_full"] & 0xF) << 4) | ((mode & 1) << 8)
         | ((fields["llr_shift"] & 0x7) << 12)),
        (PARAM, 2, (fields["n_short"] & 0x1FFF) | ((fields["q"] & 0x7F) << 16)),
        (PARAM, 3, nfix & 0xF),
        (PARAM, 4, (fields.get("d_split", 0) & 0x1F) | ((fields.get("d_full", 0) & 0x1F) << 8)
         | ((fields.get("approx", 0) & 1) << 16)),
    ]
    writes += [(PARAM, index, 0) for index in range(5, 8)]
    for f in range(min(nfix, NFIX_MAX)):
        col, lane = fpos[f] if f < len(fpos) else (0, 0)
        writes.append((PARAM, 8 + f, (lane & 0x7F) | ((col & 0x7) << 8)))
    shifts = case["shifts"]
    for i in range(case["mb"]):
        for j in range(case["nb"]):
            writes.append((SHIFT, i * 128 + j, shifts[i][j]))
    for t, row in enumerate(case["gen"]):
        value = int(row, 16)
        for w in range(GEN_WORDS):
            writes.append((GEN, t * GEN_STRIDE + w, (value >> (32 * w)) & 0xFFFFFFFF))
    for f, rows in enumerate(case["dense"]):
        for m, lanes in enumerate(rows):
            value = int(lanes, 16)
            for w in range(-(-case["z"] // 32)):
                writes.append((DENSE, f * 32 + m * 4 + w, (value >> (32 * w)) & 0xFFFFFFFF))
    return writes


def load_case(directory, name):
    with open(os.path.join(directory, name + ".json")) as handle:
        return json.load(handle)


def code_from_case(case, overrides=None, lanes=80, parts=4):
    """Code object for a case by way of its table image, as the block would see it."""
    block = Block(lanes, parts)
    for region, index, data in image_words(case, overrides):
        if not block.tab_write(0, region, index, data):
            raise ModelError("image write refused at region %d index %d" % (region, index))
    if not block.commit(0):
        raise ModelError("image fails commit validation")
    return block.code_of(0)
