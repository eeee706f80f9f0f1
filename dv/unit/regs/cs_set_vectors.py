#!/usr/bin/env python3
# ============================================================================
# cs_set_vectors.py : push check vectors of the cyclic-shift sets
# ============================================================================
"""Writes descriptors and their push results, taken from push_check of the
bit-accurate model, for the descriptor pool testbench to push one by one."""

import argparse
import os
import random
import sys

HERE = os.path.dirname(os.path.abspath(__file__))
sys.path.insert(0, os.path.join(HERE, "..", "..", "model"))
import lnt_model as lm  # noqa: E402

# Column order of the vector file, every value in decimal
FIELDS = ("tag", "lra", "kbar", "streams_log2", "symbols", "ncoh", "groups", "roots", "ncs",
          "shifts", "preambles", "load", "retry_load", "cov_src", "cs_set")

ROOT_BASE = 1


# ----------------------------------------------------------------------------
# Descriptors
# ----------------------------------------------------------------------------


def restricted(streams_log2, cs_set, **changes):
    """A restricted-set descriptor that every check accepts."""
    fields = dict(lra=1, kbar=25, streams_log2=streams_log2, symbols=2, ncoh=1, groups=2,
                  roots=4, ncs=15, shifts=1, preambles=4, load=100, retry_load=2000,
                  cov_src=lm.COV_SEQUENCE, cs_set=cs_set)
    fields.update(changes)
    return fields


def unrestricted(streams_log2, **changes):
    fields = dict(lra=0, kbar=2, streams_log2=streams_log2, symbols=12, ncoh=3, groups=4,
                  roots=4, ncs=13, shifts=10, preambles=40, load=100, retry_load=2000,
                  cov_src=lm.COV_SEQUENCE, cs_set=lm.CS_UNRESTRICTED)
    fields.update(changes)
    return fields


def directed(streams_log2):
    """One below, at and one above every limit of reasons 8, 9 and 13."""
    cases = []
    for cs_set in (lm.CS_TYPE_A, lm.CS_TYPE_B):
        for ncs in (14, 15, 16, 838, 839, 840):
            cases.append(restricted(streams_log2, cs_set, ncs=ncs))
        cases.append(restricted(streams_log2, cs_set, ncoh=1, groups=2))
        cases.append(restricted(streams_log2, cs_set, ncoh=2, groups=1))
        cases.append(restricted(streams_log2, cs_set, lra=0, kbar=5, symbols=2, ncoh=1,
                                groups=2))
        cases.append(restricted(streams_log2, cs_set, lra=1))
        # SHIFTS and the search size bound do not apply
        cases.append(restricted(streams_log2, cs_set, shifts=0))
        cases.append(restricted(streams_log2, cs_set, shifts=0, ncs=839))
        cases.append(restricted(streams_log2, cs_set, roots=2, shifts=1, preambles=64))
        cases.append(restricted(streams_log2, cs_set, roots=1, shifts=0, preambles=64))
        cases.append(restricted(streams_log2, cs_set, preambles=0))
        cases.append(restricted(streams_log2, cs_set, preambles=65))
        cases.append(restricted(streams_log2, cs_set, preambles=127))
        # Reason 13 comes after every other reason
        cases.append(restricted(streams_log2, cs_set, ncs=14, load=16385))
        cases.append(restricted(streams_log2, cs_set, lra=0, kbar=6))
        cases.append(restricted(streams_log2, cs_set, ncoh=2, groups=2))
        cases.append(restricted(streams_log2, cs_set, ncs=840, preambles=0))
        cases.append(restricted(streams_log2, cs_set, lra=0, kbar=5, symbols=1, ncoh=1,
                                groups=1, cov_src=lm.COV_FREE))
    # The unrestricted set keeps reasons 8 and 9
    cases.append(unrestricted(streams_log2))
    cases.append(unrestricted(streams_log2, shifts=0))
    cases.append(unrestricted(streams_log2, preambles=41))
    cases.append(unrestricted(streams_log2, ncs=140, shifts=1))
    cases.append(unrestricted(streams_log2, ncs=14, ncoh=1, groups=12))
    # Set 3 is refused with any other field
    cases.append(restricted(streams_log2, 3))
    cases.append(unrestricted(streams_log2, cs_set=3))
    cases.append(unrestricted(streams_log2, cs_set=3, shifts=0))
    cases.append(unrestricted(streams_log2, cs_set=3, load=16385))
    return cases


def sweep(streams_log2, count, rng):
    """Random descriptors with every field near one of its limits."""
    shapes = ((1, 1, 1), (2, 1, 2), (2, 2, 1), (12, 12, 1), (12, 3, 4), (1, 0, 1), (4, 1, 4))
    cases = []
    for _ in range(count):
        symbols, ncoh, groups = rng.choice(shapes)
        lra = rng.choice((0, 1, 1))
        cases.append(dict(
            lra=lra,
            kbar=rng.choice((0, 5, 6, 25, 26)) if rng.random() < 0.2 else (25 if lra else 5),
            streams_log2=(streams_log2 + 1 if rng.random() < 0.05 else
                          rng.choice((streams_log2, max(streams_log2 - 1, 0)))),
            symbols=symbols,
            ncoh=ncoh,
            groups=groups,
            roots=rng.choice((1, 2, 4, 64)),
            ncs=rng.choice((0, 13, 14, 15, 16, 100, 138, 139, 140, 419, 838, 839, 840, 1023)),
            shifts=rng.choice((0, 1, 2, 10, 64, 127)),
            preambles=rng.choice((0, 1, 4, 40, 64, 65, 127)),
            load=16385 if rng.random() < 0.05 else 100,
            retry_load=2000,
            cov_src=rng.choice((lm.COV_SEQUENCE, lm.COV_FREE)),
            cs_set=rng.choice((0, 1, 1, 2, 2, 3)),
        ))
    return cases


# ----------------------------------------------------------------------------
# Output
# ----------------------------------------------------------------------------


def expected_reason(fields, num_streams):
    roots = [ROOT_BASE + i for i in range(min(fields["roots"], 64))]
    desc = lm.Descriptor(
        tag=fields["tag"], lra=fields["lra"], kbar=fields["kbar"],
        streams_log2=fields["streams_log2"], symbols=fields["symbols"], ncoh=fields["ncoh"],
        groups=fields["groups"], roots=roots, ncs=fields["ncs"], shifts=fields["shifts"],
        preambles=fields["preambles"], load=fields["load"], retry_load=fields["retry_load"],
        cov_src=fields["cov_src"], cs_set=fields["cs_set"])
    return lm.push_check(desc, num_streams, queued=0, enable=True,
                         root_written=[True] * len(roots), roots_field=fields["roots"])


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("out")
    parser.add_argument("--streams", type=int, default=16)
    parser.add_argument("--sweep", type=int, default=400)
    parser.add_argument("--seed", type=int, default=int(os.environ.get("TEST_SEED", "1")))
    args = parser.parse_args()

    streams_log2 = args.streams.bit_length() - 1
    rng = random.Random(args.seed)
    cases = directed(streams_log2) + sweep(streams_log2, args.sweep, rng)

    counts = {}
    with open(args.out, "w") as out:
        for number, fields in enumerate(cases):
            fields["tag"] = number & 0xFF
            reason = expected_reason(fields, args.streams)
            counts[reason] = counts.get(reason, 0) + 1
            out.write(" ".join(str(fields[name]) for name in FIELDS) + f" {reason}\n")

    for reason in (0, 8, 9, 13):
        if not counts.get(reason):
            raise SystemExit(f"no vector ends with reason {reason}")
    summary = ", ".join(f"{r}:{counts[r]}" for r in sorted(counts))
    print(f"{len(cases)} vectors for {args.streams} streams, reasons {summary}")


if __name__ == "__main__":
    main()
