# Helpers of the unit-test vector generators (tests/unit/*/gen_*.py): the receiver model,
# the named seeds of tests/cases, NAME=value parameters from the command line, and the
# vector file with its END line. A generator is run as: gen_UNIT.py OUT [NAME=value ...].
import os
import sys

TESTS = os.path.join(os.path.dirname(os.path.abspath(__file__)), "..", "..")
sys.path.insert(0, os.path.join(TESTS, "model"))
import usher_model as model  # noqa: E402,F401  (the generators take the model from here)


def program():
    return os.path.splitext(os.path.basename(sys.argv[0]))[0]


def load_seed(name, seeds_file="dp_seeds.txt"):
    """The seed named `name` in tests/cases/<seeds_file>; a missing name stops the run."""
    with open(os.path.join(TESTS, "cases", seeds_file)) as handle:
        for line in handle:
            fields = line.split("#")[0].split()
            if fields and fields[0] == name:
                return int(fields[1])
    sys.exit("%s: no seed named %s" % (program(), name))


def parameters(**defaults):
    """The integer parameters NAME=value after the output file, over their defaults."""
    params = dict(defaults)
    params.update({key: int(value) for key, value in (arg.split("=") for arg in sys.argv[2:])})
    return params


def write_vectors(lines, goals=None):
    """Writes the vectors and "END <count>" to the output file; every directed goal must
    have been hit."""
    if goals is not None:
        missed = [name for name, hit in goals.items() if not hit]
        if missed:
            sys.exit("%s: directed vectors miss their goals: %s" % (os.path.basename(sys.argv[0]),
                                                                    ", ".join(missed)))
    with open(sys.argv[1], "w") as handle:
        handle.write("\n".join(lines) + "\nEND %d\n" % len(lines))
