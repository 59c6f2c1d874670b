import os
import subprocess
import sys

import numpy as np

HERE = os.path.dirname(os.path.abspath(__file__))
sys.path.insert(0, HERE)
import dj_model  # noqa: E402

CASES = os.path.join(HERE, "..", "tests", "cases")


def reference_row_state(mags, parts, top, approx, offset):
    """Row state of one check row from its magnitudes in block column order.

    Returns per partition (min1, min2, column slot of min1) and the row's (min1, min2, block
    column of min1). The approximate check node forms each min2 as min(min1 + offset, M), and in
    full mode the row's min2 is the second smallest partition min1 or the row's min1 plus the offset.
    """
    parts_state = []
    for p in range(parts):
        mine = [(j // parts, m) for j, m in enumerate(mags) if j % parts == p]
        pmin1 = min(m for _, m in mine)
        pidx = next(c for c, m in mine if m == pmin1)
        if approx:
            pmin2 = min(pmin1 + offset, top)
        else:
            pmin2 = min(m for c, m in mine if c != pidx)
        parts_state.append((pmin1, pmin2, pidx))
    gmin1 = min(mags)
    gidx = next(j for j, m in enumerate(mags) if m == gmin1)
    if approx:
        second = sorted(pmin1 for pmin1, _, _ in parts_state)[1] if parts > 1 else top
        gmin2 = min(second, gmin1 + offset, top)
    else:
        gmin2 = min(m for j, m in enumerate(mags) if j != gidx)
    return parts_state, (gmin1, gmin2, gidx)


def reference_decode(code, lam, parts, msg_w, k, full, limit, early, approx=False, offset=0):
    """Edge-by-edge decoder written straight from the decoding rules, for cross-checking."""
    z, nb, mb = code.z, code.nb, code.mb
    top = dj_model.msg_max(msg_w)
    lam = [int(v) for v in lam]
    for bit in np.flatnonzero(code.short):
        lam[bit] = top
    rows = []
    for i in range(mb):
        for r in range(z):
            rows.append([(j, j * z + (r + int(code.shifts[i, j])) % z) for j in range(nb)])
    edges_of = [[] for _ in range(code.n)]
    for row, edges in enumerate(rows):
        for j, bit in edges:
            edges_of[bit].append((row, j))

    beta = {}
    state = None
    for it in range(1, limit + 1):
        alpha = {}
        for row, edges in enumerate(rows):
            for j, bit in edges:
                if it == 1:
                    alpha[(row, j)] = 0
                    continue
                parts_state, global_state = state[row]
                sign = 0
                for _, _, _, part_sign in parts_state:
                    sign ^= part_sign
                sign ^= int(beta[(row, j)] < 0)
                if full:
                    gmin1, gmin2, gidx = global_state
                    mag = gmin2 if j == gidx else gmin1
                else:
                    pmin1, pmin2, pidx, _ = parts_state[j % parts]
                    mag = pmin2 if j // parts == pidx else pmin1
                mag = (mag * k + 4) // 8
                alpha[(row, j)] = -mag if sign else mag
        app = [lam[bit] + sum(alpha[edge] for edge in edges_of[bit]) for bit in range(code.n)]
        hd = [int(value < 0) for value in app]
        for bit in np.flatnonzero(code.short):
            hd[bit] = 0
        for row, edges in enumerate(rows):
            for j, bit in edges:
                value = max(-top, min(top, app[bit] - alpha[(row, j)]))
                beta[(row, j)] = top if code.short[bit] else value

        state = []
        for row, edges in enumerate(rows):
            mags = [abs(beta[(row, j)]) for j, _ in edges]
            minima, global_state = reference_row_state(mags, parts, top, approx, offset)
            parts_state = []
            for p, (pmin1, pmin2, pidx) in enumerate(minima):
                psign = 0
                for j, _ in edges:
                    if j % parts == p:
                        psign ^= int(beta[(row, j)] < 0)
                parts_state.append((pmin1, pmin2, pidx, psign))
            state.append((parts_state, global_state))

        ok = all(sum(hd[bit] for _, bit in edges) % 2 == 0 for edges in rows)
        if (early and ok) or it == limit:
            return np.array(hd, np.uint8), it, ok


passed = 0


def check(condition, text):
    global passed
    if not condition:
        raise AssertionError(text)
    passed += 1


def test_hex():
    rng = np.random.default_rng(1)
    for nbits in (1, 4, 5, 127, 128, 1669):
        bits = rng.integers(0, 2, nbits, dtype=np.uint8)
        text = dj_model.bits_to_hex(bits)
        check(len(text) == -(-nbits // 4), "hex length")
        check(int(text, 16) == sum(int(b) << n for n, b in enumerate(bits)), "hex value")
        check(np.array_equal(dj_model.hex_to_bits(text, nbits), bits), "hex round trip")
    llrs = dj_model.hex_to_llrs("80" + "7f" + "01" + "ff", 4)
    check(list(llrs) == [-1, 1, 127, -128], "llr byte order")


def test_requantize():
    for msg_w in (4, 5, 6):
        top = dj_model.msg_max(msg_w)
        for shift in range(8):
            half = (1 << (shift - 1)) if shift else 0
            for x in range(-128, 128):
                expect = max(-top, min(top, (x + half) // (1 << shift)))
                got = int(dj_model.requantize(np.array([x]), shift, msg_w)[0])
                check(got == expect, "requantize x=%d s=%d w=%d" % (x, shift, msg_w))


def test_decoder(name, overrides, noise, parts_list=(2, 4), widths=(4, 5, 6)):
    frames = len(noise)
    case = dj_model.load_case(CASES, name)
    code = dj_model.code_from_case(case, overrides, parts=1)
    rng = np.random.default_rng(11)
    info = rng.integers(0, 2, (frames, code.kout), dtype=np.uint8)
    words = code.encode(info)
    runs = 0
    for parts in parts_list:
        if code.nb < 2 * parts:
            continue
        for msg_w in widths:
            top = dj_model.msg_max(msg_w)
            lam = np.clip(np.round(top / 2 * (1 - 2 * words.astype(float)) + rng.normal(0, 1, words.shape) * np.array(noise)[:, None] * top / 2),
                          -top, top).astype(np.int32)
            lam[:, code.punct] = 0
            # tied minima inside a part
            lam[-1, : code.z] = np.where(lam[-1, : code.z] < 0, -2, 2)
            for full in (False, True):
                for k in (3, 8):
                    for early in (False, True):
                        hd, iters, passed = dj_model.decode(code, lam, parts, msg_w, k, full, 6, early)
                        for f in range(frames):
                            rhd, rit, rok = reference_decode(code, lam[f], parts, msg_w, k, full, 6, early)
                            tag = "%s P=%d W=%d full=%d k=%d et=%d frame %d" % (name, parts, msg_w, full, k, early, f)
                            check(np.array_equal(hd[f], rhd), "hard decisions differ: " + tag)
                            check(iters[f] == rit and passed[f] == rok, "iterations or pass differ: " + tag)
                            check(passed[f] == code.syndrome_ok(hd[f]), "pass is not H·c = 0: " + tag)
                            runs += 1
    return runs


def test_approx_rows():
    rng = np.random.default_rng(17)
    rows = []
    # ties of the two smallest inside one partition, then across partitions, then a lone minimum
    rows.append((4, [5, 9, 2, 7, 6, 9, 2, 8, 7, 9, 9, 9]))
    rows.append((4, [3, 6, 6, 6, 7, 3, 6, 6, 6, 7, 9, 9]))
    rows.append((4, [4, 4, 4, 4, 4, 4, 4, 4]))
    rows.append((2, [1, 3, 5, 1, 2, 3, 1, 0, 9, 0]))
    rows.append((2, [6, 2, 7, 5, 9, 9, 2, 8]))
    for _ in range(300):
        parts = int(rng.choice([2, 4]))
        rows.append((parts, [int(v) for v in rng.integers(0, 4, int(rng.integers(2 * parts, 7 * parts)))]))
    for msg_w in (4, 5, 6):
        top = dj_model.msg_max(msg_w)
        for offset in (0, 1, 3, top - 1, top, top + 5, 31):
            for parts, mags in rows:
                mags = [min(m, top) for m in mags]
                cslots = -(-len(mags) // parts)
                layout = np.full(parts * cslots, top + 1, np.int16)
                for j, m in enumerate(mags):
                    layout[(j % parts) * cslots + j // parts] = m
                minima, (gmin1, gmin2, gidx) = reference_row_state(mags, parts, top, True, offset)
                tag = "W=%d d=%d P=%d row %s" % (msg_w, offset, parts, mags)
                min1, min2, idx = dj_model._approx_minima(layout[None, :], parts, cslots, top, offset, False)
                check([(int(a), int(b), int(c)) for a, b, c in zip(min1[0], min2[0], idx[0])] == minima,
                      "split row state: " + tag)
                min1, min2, idx = dj_model._approx_minima(layout[None, :], parts, cslots, top, offset, True)
                column = (int(idx[0]) % cslots) * parts + int(idx[0]) // cslots
                check((int(min1[0]), int(min2[0]), column) == (gmin1, gmin2, gidx), "full row state: " + tag)

    # a tie inside one partition is visible: only the first edge gets min2
    minima, _ = reference_row_state([2, 5, 6, 8, 2, 9, 9, 9], 4, 15, True, 3)
    check(minima[0] == (2, 5, 0), "tie inside a partition names the first column slot")
    _, state = reference_row_state([4, 3, 6, 8, 9, 9, 3, 9], 4, 15, True, 5)
    check(state == (3, 3, 1), "tie across partitions leaves the row's min2 equal to min1")
    _, state = reference_row_state([4, 3, 6, 8, 9, 9, 9, 9], 4, 15, True, 5)
    check(state == (3, 4, 1), "row min2 from the second partition min1")
    _, state = reference_row_state([9, 3, 9, 9, 9, 9, 9, 9], 4, 15, True, 40)
    check(state == (3, 9, 1), "row min2 from min1 plus d and the other partitions")
    minima, state = reference_row_state([12, 14, 13, 14, 13, 14, 14, 14], 2, 15, True, 40)
    check(minima[0] == (12, 15, 0) and state == (12, 14, 0), "offset above M clamped")


def approx_frames(code, words, rng):
    """LLRs of small magnitude, so that both minima tie in many row parts."""
    frames = []
    for low in (1, 1, 2, 3):
        sign = 1 - 2 * words.astype(np.int32)
        flip = rng.random(words.shape) < 0.06
        lam = np.where(flip, -sign, sign) * rng.integers(low, low + 2, words.shape)
        frames.append(lam)
    lam = np.stack(frames)
    lam[:, code.punct] = 0
    return lam


def test_decoder_approx(name, overrides, parts_list=(2, 4), widths=(4, 5, 6)):
    case = dj_model.load_case(CASES, name)
    code = dj_model.code_from_case(case, overrides, parts=1)
    rng = np.random.default_rng(19)
    info = rng.integers(0, 2, code.kout, dtype=np.uint8)
    lam = approx_frames(code, code.encode(info), rng)
    runs = 0
    for parts in parts_list:
        if code.nb < 2 * parts:
            continue
        for msg_w in widths:
            top = dj_model.msg_max(msg_w)
            frames = np.clip(lam * (top // 7 + 1), -top, top)
            for full in (False, True):
                for offset in (0, 2, top, top + 9):
                    k = 5 if full else 2
                    hd, iters, passed = dj_model.decode(code, frames, parts, msg_w, k, full, 5, False, approx=True,
                                                        offset=offset)
                    for f in range(len(frames)):
                        rhd, rit, rok = reference_decode(code, frames[f], parts, msg_w, k, full, 5, False, True, offset)
                        tag = "approximate %s P=%d W=%d full=%d d=%d frame %d" % (name, parts, msg_w, full, offset, f)
                        check(np.array_equal(hd[f], rhd), "hard decisions differ: " + tag)
                        check(iters[f] == rit and passed[f] == rok, "iterations or pass differ: " + tag)
                        runs += 1
    return runs


def test_block_approx():
    case = dj_model.load_case(CASES, "s8")
    block = dj_model.Block(80, 2, 5)
    for region, index, data in dj_model.image_words(case, {"d_split": 1, "d_full": 50, "approx": 1}):
        check(block.tab_write(1, region, index, data), "image write with offsets")
    check(block.commit(1), "commit with d above M")
    code = block.code_of(1)
    # 50 is kept as its low five bits, 18, which is above M
    offsets = {False: 1, True: 18}
    check((code.d_split, code.d_full, code.approx_default) == (1, 18, True), "offsets read from index 4")
    rng = np.random.default_rng(29)
    word = code.encode(rng.integers(0, 2, code.kout, dtype=np.uint8))
    frames = approx_frames(code, word, rng) * 4
    frames = [np.concatenate([lam[code.tx_positions], np.zeros(-code.t % 64, np.int64)]) for lam in frames]

    # selection: slot default (approximate here), exact, approximate, reject
    jobs = [(select, mode, llrs) for llrs in frames for select in range(4) for mode in (1, 2)] + [(3, 0, frames[0])]
    for tag, (select, mode, _) in enumerate(jobs):
        reject = block.push(1 | (4 << 3) | (mode << 8) | (select << 12) | ((tag + 1) << 16))
        check(reject == (select == 3), "selection %d mode %d reject flag" % (select, mode))
    differ = 0
    for tag, (select, mode, llrs) in enumerate(jobs):
        job, user, bits = block.frame(llrs)
        check(job.tag == tag + 1, "jobs in push order")
        block.done(tag + 1)
        if select == 3:
            check(job.reject and user == dj_model.cpl_word(reject=True, tag=tag + 1), "fourth selection rejected")
            continue
        full = mode == 2
        lam, _, _ = block.frame_lambda(code, llrs)
        k = code.k_full if full else code.k_split
        rhd, rit, rok = reference_decode(code, lam, 2, 5, k, full, 4, False, select != 1, offsets[full])
        check(np.array_equal(bits, np.asarray(rhd)[code.info_positions]), "selection %d mode %d bits" % (select, mode))
        check(user & 0x1F == rit and (user >> 6) & 1 == rok, "selection %d mode %d status" % (select, mode))
        # the other mode's offset must give other bits somewhere, or the check above proves little
        if select != 1:
            other, _, _ = reference_decode(code, lam, 2, 5, k, full, 4, False, True, offsets[not full])
            differ += not np.array_equal(np.asarray(other), np.asarray(rhd))
    check(differ > 0, "offsets of the two modes give the same results on every frame")

    # the default flag clear makes the slot default exact
    for region, index, data in dj_model.image_words(case, {"d_split": 1}):
        block.tab_write(1, region, index, data)
    check(block.commit(1), "commit with the flag clear")
    block.push(1 | (4 << 3) | (1 << 8) | (0x77 << 16))
    job, user, bits = block.frame(frames[0])
    lam, _, _ = block.frame_lambda(block.code_of(1), frames[0])
    rhd, rit, _ = reference_decode(block.code_of(1), lam, 2, 5, case["k_split"], False, 4, False)
    check(not job.approx and np.array_equal(bits, np.asarray(rhd)[code.info_positions]), "slot default exact")


def test_codes():
    for name in sorted(os.listdir(CASES)):
        if not name.endswith(".json"):
            continue
        case = dj_model.load_case(CASES, name[:-5])
        code = dj_model.code_from_case(case, parts=1)
        rng = np.random.default_rng(5)
        info = rng.integers(0, 2, (8, code.kout), dtype=np.uint8)
        words = code.encode(info)
        for c, u in zip(words, info):
            check(code.syndrome_ok(c), name + ": encoder output fails H·c = 0")
            check(np.array_equal(c[code.info_positions], u), name + ": encoder not systematic")
        top = 15
        lam = top * (1 - 2 * words.astype(np.int32))
        for parts in (2, 4):
            if code.nb >= 2 * parts:
                hd, iters, passed = dj_model.decode(code, lam, parts, 5, case["k_split"], False, 8, True)
                check((iters == 1).all() and passed.all() and np.array_equal(hd, words), name + ": noiseless decode")


def test_block():
    block = dj_model.Block(80, 4, 5)
    case = dj_model.load_case(CASES, "s8")
    check(block.push(0x00010000) is True, "push to an empty slot is a reject")
    check(not block.commit(0), "commit of a never written bank")
    for region, index, data in dj_model.image_words(case):
        check(block.tab_write(0, region, index, data), "image write")
    check(not block.tab_write(0, 4, 0, 0), "region 4 is out of range")
    check(not block.tab_write(0, 1, 72, 0), "shift column 72 is out of range")
    check(not block.tab_write(0, 2, 80 * 16, 0), "generator row at the lane count is out of range")
    check(not block.tab_write(0, 3, 3, 0), "dense word 3 is out of range")
    check(not block.tab_write(0, 1, 5, 80), "shift of the lane count is out of range")
    check(block.tab_write(0, 1, 5, case["shifts"][0][5]), "shift rewritten")
    narrow = dj_model.Block(64, 4, 5)
    check(not narrow.tab_write(0, 3, 2, 0) and narrow.tab_write(0, 3, 1, 0), "dense word 2 at 64 lanes")
    check(block.commit(0), "commit of a loaded bank")
    check(block.push(0x0002_0000) is False, "push to a loaded slot")
    job, user, bits = block.frame(np.zeros(64, np.int32))
    check(job.reject and user == dj_model.cpl_word(reject=True, tag=1) and bits.size == 0, "reject job result")
    job, user, bits = block.frame(np.zeros(64, np.int32))
    check(not job.reject and (user >> 8) & 1 == 1, "short frame flag")
    check(block.tab_write(0, 0, 4, 0), "write to the idle shadow")
    block.done(1)
    block.done(2)
    check(block.slots[0][1].refs == 0, "bank released")

    # the old bank, now the shadow, accepts writes until it is bound
    for region, index, data in dj_model.image_words(case, {"k_split": 3}):
        check(block.tab_write(0, region, index, data), "shadow write")
    check(block.commit(0), "second commit")
    check(block.push(0x0003_0008) is False, "push bound to the second bank")
    check(block.commit(0), "commit back while bound")
    check(not block.tab_write(0, 0, 0, 0), "write to a busy shadow")
    code = block.slots[0][0].code
    word = code.encode(np.zeros(code.kout, np.uint8))
    llrs = np.where(word[code.tx_positions] == 0, 60, -60)
    llrs = np.concatenate([llrs, np.zeros(-len(llrs) % 64, np.int64)])
    job, user, bits = block.frame(llrs)
    check(job.bank.code.k_split == 3 and job.limit == 1, "job bound at push")
    check(user & 0x1F == 1 and (user >> 6) & 1 == 1 and bits.size == code.kout, "clean frame result")
    block.done(3)
    check(block.tab_write(0, 0, 0, 0), "write after the job left")
    check(not block.set_limit(0) and block.set_limit(31), "limit register")
    block.push(0x0004_0000)
    job, user, bits = block.frame(np.zeros(64, np.int32))
    check((user >> 8) & 1 == 1 and user & 0x1F == 31, "short all-zero frame runs to the limit")


def test_written():
    case = dj_model.load_case(CASES, "s8")
    words = dj_model.image_words(case)
    param = {index: data for region, index, data in words if region == dj_model.PARAM}
    nfix = len(case["fpos"])
    check(nfix > 1, "s8 has more than one listed position")

    def load(block, slot, skip=()):
        for region, index, data in words:
            if region != dj_model.PARAM or index not in skip:
                check(block.tab_write(slot, region, index, data), "image write")

    # each of words 0 to 3 and the last list word left out, on its own slot
    block = dj_model.Block(80, 4, 5)
    for slot, index in enumerate((0, 1, 2, 3, 8 + nfix - 1)):
        load(block, slot, (index,))
        check(not block.commit(slot), "commit with parameter word %d not written" % index)
        check(block.active[slot] == 0 and not block.active_bank(slot).valid, "active bank kept")
        check(block.tab_write(slot, dj_model.PARAM, index, param[index]), "missing word written")
        check(block.commit(slot), "commit once parameter word %d is written" % index)

    # reserved indices and unlisted positions are not needed
    load(block, 5, (4, 5, 6, 7))
    check(block.commit(5), "commit without indices 4 to 7")
    check(not block.slots[5][1].written[8 + nfix :].any(), "unlisted positions not written")

    # refused writes set no flag, and reset clears every flag
    check(not block.tab_write(6, dj_model.PARAM, 16, 0), "index 16 is out of range")
    check(not block.slots[6][1].written.any(), "refused write set a flag")
    load(block, 7)
    check(block.slots[7][1].written[:4].all(), "flags set by the image")
    block.reset()
    check(not block.commit(7), "commit after reset with nothing written")
    check(not any(bank.written.any() for slot in block.slots for bank in slot), "flags cleared by reset")
    load(block, 7)
    check(block.commit(7), "commit after the image is written again")


def test_server():
    lines = ["reset", "image s8", "limit 5"]
    case = dj_model.load_case(CASES, "s8")
    writes = dj_model.image_words(case)
    lines += ["tab 2 %d %d %08x" % w for w in writes]
    lines += ["commit 2", "encode 2 7", "push 00070402", "quit"]
    proc = subprocess.run(
        [sys.executable, os.path.join(HERE, "dj_server.py"), "--cases", CASES],
        input="\n".join(lines) + "\n", capture_output=True, text=True, timeout=60, check=True)
    reply = proc.stdout.splitlines()
    check(reply[0] == "ok" and reply[1] == str(len(writes)), "server image header")
    rest = reply[2 + len(writes) :]
    check(rest[0] == "ok" and all(r == "ok" for r in rest[1 : 2 + len(writes)]), "server writes")
    cw = rest[2 + len(writes)].split()
    check(cw[0] == "cw" and rest[3 + len(writes)] == "ok 0", "server encode and push")
    tx = dj_model.hex_to_bits(cw[4], int(cw[3]))
    llrs = np.where(tx == 0, 40, -40)
    llrs = np.concatenate([llrs, np.zeros(-len(llrs) % 64, np.int64)])
    text = bytes(int(v) & 0xFF for v in llrs[::-1]).hex()
    proc = subprocess.run(
        [sys.executable, os.path.join(HERE, "dj_server.py"), "--cases", CASES],
        input="\n".join(lines[:-1] + ["frame %d %s" % (len(llrs), text), "done 7", "quit"]) + "\n",
        capture_output=True, text=True, timeout=60, check=True)
    exp = proc.stdout.splitlines()[-2].split()
    check(exp[0] == "exp" and exp[1] == "7" and exp[3] == cw[1] and exp[4] == cw[2], "server frame " + " ".join(exp))
    check(int(exp[2], 16) == dj_model.cpl_word(1, True, tag=7), "server status")
    check(proc.stdout.splitlines()[-1] == "ok", "server done")


class PlainCode:
    """Positions, parity check and encoder of one case, written from the interface rules with loops."""

    def __init__(self, case, overrides=None):
        fields = dict(case)
        fields.update(overrides or {})
        self.z, self.nb, self.mb = case["z"], case["nb"], case["mb"]
        self.kb = self.nb - self.mb
        self.n = self.nb * self.z
        self.shifts = case["shifts"]
        self.gen = [int(row, 16) for row in case["gen"]]
        self.dense = [[int(lanes, 16) for lanes in rows] for rows in case["dense"]]
        z, q, n_short = self.z, fields["q"], fields["n_short"]
        short = set()
        punct = set()
        for j in range(self.kb):
            sh = min(z - q, max(0, n_short - j * (z - q)))
            short.update(j * z + lane for lane in range(sh))
            punct.update(j * z + lane for lane in range(z - q, z))
        self.fbits = [(self.kb + col) * z + lane for col, lane in case["fpos"]]
        self.info = [pos for pos in range(self.kb * z) if pos not in short] + self.fbits
        self.tx = [pos for pos in range(self.n) if pos not in short and pos not in punct]

    def checks_ok(self, word):
        for i in range(self.mb):
            for r in range(self.z):
                parity = 0
                for j in range(self.nb):
                    parity ^= word[j * self.z + (r + self.shifts[i][j]) % self.z]
                if parity:
                    return False
        return True

    def encode(self, info):
        z, kb = self.z, self.kb
        word = [0] * self.n
        for pos, value in zip(self.info, info):
            word[pos] = int(value)
        for pos in self.fbits:
            word[pos] = 0

        # circulant part, one information one at a time
        for pos in range(kb * z):
            if not word[pos]:
                continue
            j, t = divmod(pos, z)
            for m in range(self.mb):
                for l in range(z):
                    word[(kb + m) * z + l] ^= (self.gen[(l - t) % z] >> (j * 6 + m)) & 1

        # dense rows where the listed positions differ from the input
        wanted = [int(v) for v in info[len(info) - len(self.fbits):]] if self.fbits else []
        differ = [word[pos] != bit for pos, bit in zip(self.fbits, wanted)]
        for f, flip in enumerate(differ):
            if not flip:
                continue
            for m in range(self.mb):
                for l in range(z):
                    word[(kb + m) * z + l] ^= (self.dense[f][m] >> l) & 1
        return word


def beats_hex(bits, beats):
    value = sum(int(b) << n for n, b in enumerate(bits))
    return "%0*x" % (beats * 32, value)


def test_encoder_requests():
    rng = np.random.default_rng(23)
    variants = [("s8", {}), ("s8", {"n_short": 20, "q": 3}), ("s4", {"q": 2}), ("c1920", {"q": 1})]
    for name, overrides in variants:
        case = dj_model.load_case(CASES, name)
        plain = PlainCode(case, overrides)
        block = dj_model.Block(80, 2, 5)
        for region, index, data in dj_model.image_words(case, overrides):
            block.tab_write(4, region, index, data)
        check(block.commit(4), name + ": commit for the encoder")
        kout = len(plain.info)
        beats = -(-kout // 128)
        tag = "%s %s" % (name, overrides)
        check(block.code_of(4).kout == kout and block.code_of(4).t == len(plain.tx), "lengths: " + tag)

        # right length, with the bits past Kout random
        for _ in range(3):
            bits = rng.integers(0, 2, beats * 128, dtype=np.uint8)
            check(block.enc_start(4), "start binds: " + tag)
            wrong, tx = block.enc_data(bits, beats)
            word = plain.encode(bits[:kout])
            check(not wrong, "right length flagged: " + tag)
            check([int(v) for v in tx] == [word[pos] for pos in plain.tx], "transmitted bits: " + tag)
            check(plain.checks_ok(word), "H·c of the plain encoder: " + tag)
            check([word[pos] for pos in plain.info] == [int(v) for v in bits[:kout]], "systematic: " + tag)
            block.enc_done()

        # short input padded with zeros, long input cut at Kout
        for count in sorted({1, beats - 1, beats + 1, beats + 3} - {0}):
            bits = rng.integers(0, 2, count * 128, dtype=np.uint8)
            check(block.enc_start(4), "start binds: " + tag)
            wrong, tx = block.enc_data(bits, count)
            used = np.zeros(kout, np.uint8)
            used[: min(kout, bits.size)] = bits[:kout]
            word = plain.encode(used)
            check(wrong == (count != beats), "length flag for %d beats: %s" % (count, tag))
            check([int(v) for v in tx] == [word[pos] for pos in plain.tx], "%d beats: %s" % (count, tag))
            block.enc_done()
        check(block.active_bank(4).refs == 0, "bank released: " + tag)

    # binding: a codeword keeps the bank of its first beat across a commit
    case = dj_model.load_case(CASES, "s8")
    old = PlainCode(case)
    new = PlainCode(case, {"n_short": 11})
    block = dj_model.Block(80, 4, 5)
    check(not block.enc_start(0), "start on a slot never loaded")
    for region, index, data in dj_model.image_words(case):
        block.tab_write(0, region, index, data)
    block.commit(0)
    for region, index, data in dj_model.image_words(case, {"n_short": 11}):
        check(block.tab_write(0, region, index, data), "shadow write before binding")
    bits = rng.integers(0, 2, 128, dtype=np.uint8)
    check(block.enc_start(0), "start on the first bank")
    check(block.commit(0), "commit while a codeword is open")
    check(not block.tab_write(0, 0, 4, 0), "write to the bank the open codeword holds")
    _, tx = block.enc_data(bits, 1)
    word = old.encode(bits[: len(old.info)])
    check([int(v) for v in tx] == [word[pos] for pos in old.tx], "codeword encoded with its own bank")
    check(block.enc_start(0), "start on the second bank")
    _, tx = block.enc_data(bits, 1)
    word = new.encode(bits[: len(new.info)])
    check([int(v) for v in tx] == [word[pos] for pos in new.tx], "codeword on the committed bank")
    check(not block.tab_write(0, 0, 4, 0), "write to a bank held until its last output beat")
    block.enc_done()
    check(block.tab_write(0, 0, 4, 0), "write after the codeword left")
    block.enc_done()
    for request in (block.enc_done, lambda: block.enc_data(bits, 1)):
        refused = False
        try:
            request()
        except dj_model.ModelError:
            refused = True
        check(refused, "encoder request with nothing open or pending accepted")


def test_server_encoder():
    case = dj_model.load_case(CASES, "s8")
    plain = PlainCode(case)
    writes = dj_model.image_words(case)
    kout = len(plain.info)
    rng = np.random.default_rng(31)
    bits = rng.integers(0, 2, 2 * 128, dtype=np.uint8)
    lines = ["reset", "enc_start 6", "enc_done"]
    lines += ["tab 6 %d %d %08x" % w for w in writes]
    lines += ["commit 6", "enc_start 6", "enc_data 1 " + beats_hex(bits[:128], 1), "enc_start 6",
              "enc_data 2 " + beats_hex(bits, 2), "enc_done", "enc_done", "enc_data 0 -", "quit"]
    proc = subprocess.run(
        [sys.executable, os.path.join(HERE, "dj_server.py"), "--cases", CASES],
        input="\n".join(lines) + "\n", capture_output=True, text=True, timeout=60, check=True)
    reply = proc.stdout.splitlines()
    check(reply[:2] == ["ok", "drop"], "server start on an empty slot " + " ".join(reply[:2]))
    check(reply[2].startswith("error"), "server encoder done with none pending")
    rest = reply[3 + len(writes):]
    check(rest[0] == "ok" and rest[1] == "ok", "server commit and start")
    word = plain.encode(bits[:kout])
    wanted = "".join(str(word[pos]) for pos in plain.tx)
    for line, flag in ((rest[2], 0), (rest[4], 1)):
        fields = line.split()
        check(fields[0] == "ecw" and int(fields[1]) == flag and int(fields[2]) == len(plain.tx), "server " + line)
        tx = int(fields[3], 16)
        check("".join(str((tx >> n) & 1) for n in range(len(plain.tx))) == wanted, "server codeword bits")
    check(rest[3] == "ok" and rest[5:7] == ["ok", "ok"], "server second start and done")
    check(rest[7].startswith("error"), "server encoder data of no beats")


def main():
    try:
        run_all()
    except AssertionError as error:
        print("selftest failure: %s" % error)
        print("selftest: %d passed, 1 failed" % passed)
        return 1
    print("selftest: %d passed, 0 failed" % passed)
    return 0


def run_all():
    test_hex()
    test_requantize()
    test_codes()
    test_block()
    test_written()
    test_server()
    test_encoder_requests()
    test_server_encoder()
    runs = test_decoder("s8", {}, (0.3, 0.5, 0.7, 0.9))
    runs += test_decoder("s8", {"n_short": 20, "q": 3}, (0.3, 0.6))
    runs += test_decoder("s4", {}, (0.4, 0.8), parts_list=(2,))
    runs += test_decoder("c1920", {"n_short": 300, "q": 1}, (0.35, 0.5), widths=(5,))
    print("selftest: %d decoded frames compared with the edge-by-edge decoder" % runs)
    test_approx_rows()
    test_block_approx()
    runs = test_decoder_approx("s8", {})
    runs += test_decoder_approx("s8", {"n_short": 20, "q": 3}, widths=(5,))
    runs += test_decoder_approx("s4", {}, parts_list=(2,), widths=(5,))
    runs += test_decoder_approx("c1920", {"n_short": 300, "q": 1}, parts_list=(4,), widths=(5,))
    print("selftest: %d approximate decoded frames compared with the edge-by-edge decoder" % runs)


if __name__ == "__main__":
    sys.exit(main())
