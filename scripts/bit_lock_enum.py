#!/usr/bin/env python3
"""Lock-failure and false-lock probabilities of the bit-lock rule (chapter "Logical PHY", "Bit
alignment"), by exact enumeration.

A bit-level model of lock rules 1 to 5 (the rule of the chapter, and with --old the rule before
the runs of neighbouring offsets, the words one bit away from a marker and the clear of 31 equal
bits) hunts on the ALIGN pattern of a lane at true offset o. Each corrupted word has one bit
flipped, words independent, word error rate p. Per instance only these flips can change a marker
word, or a word one bit away from a marker, at offsets o - 2 .. o + 2: the last bit of the
position-63 word, the first, the last or another bit of ALIGN_MARK and of ALIGN_SPACE, and the
first bit of the position-2 word; every other flip is taken as no flip. The script enumerates
every combination of those outcomes over the instances with at most --max-errors corrupted words,
runs the hunt from the strobe after the position-1 word of the instance before the first, and sums
the probabilities of the combinations in which the lane is not locked at the true offset and
phase with its position-1 event at the last instance's ALIGN_SPACE strobe (lock failure), or is
locked elsewhere (false lock). Offsets 3 to 16 give the same figures as 8 (no strobe boundary
within o - 2 .. o + 2 matters there), so the script prints o = 1, 2, 8 and 16.

Usage: scripts/bit_lock_enum.py [--instances N] [--max-errors K] [--old]
"""
import argparse
import copy

MARK, SPACE, FILL = 0xFFFF, 0x0000, 0x5555
PERIOD = 64


def bits_of(word):
    return [(word >> i) & 1 for i in range(16)]


def popcount(x):
    return bin(x).count("1")


class Hunter:
    """Lock rule of one lane, strobe by strobe: strobe(s, words) with words[o - 1] the aligned
    word at offset o in strobe s (strobe count s modulo 64); returns the position-1 event."""

    def __init__(self, new_rule):
        self.new = new_rule
        self.cand = False
        self.locked = False

    def strobe(self, s, words):
        if self.locked:
            return (s - 1) % PERIOD == self.f
        ones = [w == MARK for w in words]
        zeros = [w == SPACE for w in words]
        if self.new and all(ones):
            ones = [False] * 16
        if self.new and all(zeros):
            zeros = [False] * 16
        near1 = [popcount(w ^ MARK) <= 1 for w in words]
        near0 = [popcount(w ^ SPACE) <= 1 for w in words]
        lock_now = False
        drop = False
        at_space = False
        if self.cand:
            at_mark = s % PERIOD == self.f
            at_space = (s - 1) % PERIOD == self.f
            expect = ones if at_mark else zeros if at_space else None
            got = [o for o in self.offs if expect is not None and expect[o - 1]]
            hit = len(got) > 0
            if hit:
                self.hits = min(self.hits + 1, 3)
                if at_mark:
                    self.got_mark = True
                else:
                    self.got_space = True
                self.offs = got
            if self.new:
                if at_mark and any(near1[o - 1] for o in self.offs):
                    self.got_mark = True
                if at_space and any(near0[o - 1] for o in self.offs):
                    self.got_space = True
            if at_mark:
                self.mark_seen = hit
            if at_space:
                miss = not hit and not self.mark_seen
                drop = miss and (self.missed or self.hits == 1)
                self.missed = miss
            lock_now = (not drop and self.hits >= 3 and self.got_mark and self.got_space and
                        len(self.offs) == 1)
        if drop:
            self.cand = False
        if lock_now:
            self.locked = True
            self.o = self.offs[0]
            return at_space
        if not self.cand:
            if any(ones):
                kind, vec, f = 1, ones, s % PERIOD
            elif any(zeros):
                kind, vec, f = 0, zeros, (s - 1) % PERIOD
            else:
                return False
            offs = [vec.index(True) + 1]
            while self.new and len(offs) < 3 and offs[-1] < 16 and vec[offs[-1]]:
                offs.append(offs[-1] + 1)
            self.cand, self.offs, self.f = True, offs, f
            self.hits, self.got_mark, self.got_space = 1, kind == 1, kind == 0
            self.mark_seen, self.missed = kind == 1, False
        return False


# Outcomes per instance: (flipped bit or None, class) of the position-63 word, ALIGN_MARK,
# ALIGN_SPACE and the position-2 word. Classes: 'ok' 1 - p, 'ok16' 1 - p/16 (the flips of the
# word that matter have probability p/16), 'b' p/16, 'mid' 14 p/16 (bits 1 to 14, alike).
W_EDGE63 = [(None, "ok16"), (15, "b")]
W_MARKER = [(None, "ok"), (0, "b"), (15, "b"), (7, "mid")]
W_EDGE2 = [(None, "ok16"), (0, "b")]
OUTCOMES = [((a[0], b[0], c[0], e[0]), (a[1], b[1], c[1], e[1]),
             sum(x[0] is not None for x in (a, b, c, e)))
            for a in W_EDGE63 for b in W_MARKER for c in W_MARKER for e in W_EDGE2]


def run_instance(hunter, d, i, flips, o_t):
    """Strobes around instance i (words 64 i - 2 .. 64 i + 3 at the true offset) of a lane whose
    transmitted word k starts at stream bit 16 k + d; returns the position-1 event of the
    instance's ALIGN_SPACE strobe."""
    k0 = PERIOD * i - 4
    bits = []
    for k in range(k0, PERIOD * i + 5):
        pos = k % PERIOD
        w = MARK if pos == 0 else SPACE if pos == 1 else FILL
        rel = {PERIOD - 1: 0, 0: 1, 1: 2, 2: 3}.get(pos)
        if rel is not None and flips[rel] is not None:
            w ^= 1 << flips[rel]
        bits += bits_of(w)
    base = d + 16 * k0

    def strobe_of(k):  # strobe whose aligned word at the true offset is word k
        return (d + 16 * k - o_t + 16) // 16

    event = False
    for s in range(strobe_of(PERIOD * i - 2), strobe_of(PERIOD * i + 3) + 1):
        words = []
        for o in range(1, 17):
            start = 16 * s + o - 16 - base
            words.append(sum(b << j for j, b in enumerate(bits[start:start + 16])))
        p1 = hunter.strobe(s, words)
        if s == strobe_of(PERIOD * i + 1):
            event = p1
    return event, strobe_of(PERIOD * i) % PERIOD


def enumerate_hunts(new_rule, d, n_inst, max_err):
    o_t = d if d >= 1 else 16
    fails, falses = [], []

    def dfs(h, i, counts, nerr):
        for flips, classes, ne in OUTCOMES:
            if nerr + ne > max_err:
                continue
            h2 = copy.deepcopy(h)
            event, true_f = run_instance(h2, d, i, flips, o_t)
            c2 = dict(counts)
            for c in classes:
                c2[c] = c2.get(c, 0) + 1
            if h2.locked and (h2.o != o_t or h2.f != true_f):
                falses.append(c2)
            elif h2.locked:
                if i == n_inst and not event:
                    fails.append(c2)
            elif i == n_inst:
                fails.append(c2)
            else:
                dfs(h2, i + 1, c2, nerr + ne)

    dfs(Hunter(new_rule), 1, {}, 0)
    return fails, falses


def probability(combos, p):
    total = 0.0
    for c in combos:
        total += ((1 - p) ** c.get("ok", 0) * (1 - p / 16) ** c.get("ok16", 0) *
                  (p / 16) ** c.get("b", 0) * (14 * p / 16) ** c.get("mid", 0))
    return total


def main():
    ap = argparse.ArgumentParser(description=__doc__.splitlines()[0])
    ap.add_argument("--instances", type=int, default=3, help="marker instances (3: 6 words)")
    ap.add_argument("--max-errors", type=int, default=5, help="corrupted words at most")
    ap.add_argument("--old", action="store_true", help="the rule without runs and near words")
    args = ap.parse_args()
    for d in (1, 2, 8, 0):
        fails, falses = enumerate_hunts(not args.old, d, args.instances, args.max_errors)
        print("o = %2d, %d marker words:" % (d if d else 16, 2 * args.instances),
              "  ".join("p = %g: fail %.2e, false %.2e" %
                        (p, probability(fails, p), probability(falses, p))
                        for p in (0.04, 0.01, 0.001)), flush=True)


if __name__ == "__main__":
    main()
