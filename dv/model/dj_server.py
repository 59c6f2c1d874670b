import argparse
import os
import sys

import numpy as np

sys.path.insert(0, os.path.dirname(os.path.abspath(__file__)))
import dj_model  # noqa: E402

OVERRIDES = ("k_split", "k_full", "mode", "llr_shift", "n_short", "q", "z", "nb", "mb", "nfix", "d_split", "d_full",
             "approx")


class Server:
    def __init__(self, lanes, parts, msg_w, cases):
        self.block = dj_model.Block(lanes, parts, msg_w)
        self.cases_dir = cases
        self.cases = {}

    def case(self, name):
        if name not in self.cases:
            self.cases[name] = dj_model.load_case(self.cases_dir, name)
        return self.cases[name]

    def handle(self, line):
        words = line.split()
        if not words:
            raise ValueError("empty request")
        command, args = words[0], words[1:]
        handler = getattr(self, "do_" + command, None)
        if handler is None:
            raise ValueError("unknown request " + command)
        return handler(*args)

    def do_reset(self):
        self.block.reset()
        return "ok"

    def do_image(self, name, *pairs):
        overrides = {}
        for pair in pairs:
            key, _, value = pair.partition("=")
            if key not in OVERRIDES or not value:
                raise ValueError("bad override " + pair)
            overrides[key] = int(value, 0)
        writes = dj_model.image_words(self.case(name), overrides)
        lines = ["%d" % len(writes)]
        lines += ["%d %d %08x" % (region, index, data) for region, index, data in writes]
        return "\n".join(lines)

    def do_tab(self, slot, region, index, data):
        ok = self.block.tab_write(self.slot(slot), int(region), int(index), int(data, 16))
        return "ok" if ok else "err"

    def do_commit(self, slot):
        return "ok" if self.block.commit(self.slot(slot)) else "err"

    def do_limit(self, value):
        return "ok" if self.block.set_limit(int(value)) else "err"

    def do_push(self, desc):
        return "ok %d" % self.block.push(int(desc, 16) & 0xFFFFFFFF)

    def do_frame(self, nllr, data):
        count = int(nllr)
        llrs = dj_model.hex_to_llrs(data, count) if count else np.zeros(0, np.int32)
        job, user, bits = self.block.frame(llrs)
        return "exp %d %012x %d %s" % (job.tag, user, bits.size, dj_model.bits_to_hex(bits))

    def do_done(self, tag):
        self.block.done(int(tag))
        return "ok"

    def do_encode(self, slot, seed, *flags):
        if flags not in ((), ("zero",)):
            raise ValueError("bad encode flag")
        code = self.block.code_of(self.slot(slot))
        if flags:
            info = np.zeros(code.kout, np.uint8)
        else:
            info = np.random.default_rng(int(seed)).integers(0, 2, code.kout, dtype=np.uint8)
        word = code.encode(info)
        tx = word[code.tx_positions]
        return "cw %d %s %d %s" % (code.kout, dj_model.bits_to_hex(info), code.t, dj_model.bits_to_hex(tx))

    def do_enc_start(self, slot):
        return "ok" if self.block.enc_start(self.slot(slot)) else "drop"

    def do_enc_data(self, beats, data):
        count = int(beats)
        if count < 1:
            raise ValueError("encoder codeword of no beats")
        bits = dj_model.hex_to_bits(data, count * dj_model.ENC_BEAT_BITS)
        wrong, tx = self.block.enc_data(bits, count)
        return "ecw %d %d %s" % (wrong, tx.size, dj_model.bits_to_hex(tx))

    def do_enc_done(self):
        self.block.enc_done()
        return "ok"

    def do_check(self, slot, nbits, data):
        code = self.block.code_of(self.slot(slot))
        if int(nbits) != code.n:
            raise ValueError("check of %s bits on a code of %d" % (nbits, code.n))
        return "ok %d" % code.syndrome_ok(dj_model.hex_to_bits(data, code.n))

    @staticmethod
    def slot(text):
        value = int(text)
        if not 0 <= value < dj_model.SLOTS:
            raise ValueError("slot out of range")
        return value


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--lanes", type=int, default=80)
    parser.add_argument("--parts", type=int, default=4)
    parser.add_argument("--msg-w", type=int, default=5)
    parser.add_argument("--cases", default="dv/tests/cases")
    args = parser.parse_args()
    server = Server(args.lanes, args.parts, args.msg_w, args.cases)
    for line in sys.stdin:
        if line.split()[:1] == ["quit"]:
            break
        try:
            reply = server.handle(line)
        except Exception as error:  # every failure goes back to the testbench as one line
            reply = "error %s" % (" ".join(str(error).split()) or type(error).__name__)
        sys.stdout.write(reply + "\n")
        sys.stdout.flush()
    return 0


if __name__ == "__main__":
    sys.exit(main())
