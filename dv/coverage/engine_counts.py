#!/usr/bin/env python3
# Engine cover point counts against the engine model

import argparse
import pathlib
import shlex
import sys
import tempfile

ROOT = pathlib.Path(__file__).resolve().parents[2]
sys.path.insert(0, str(ROOT / "dv" / "unit" / "tse"))

import gen_cases  # noqa: E402
import tse_model as tm  # noqa: E402

UNITS = ROOT / "dv" / "coverage" / "units.list"
RESULTS = []


def report(name, passed, detail):
    RESULTS.append(passed)
    print(f"{'PASS' if passed else 'FAIL'}  {name}: {detail}", flush=True)


def stimulus_arguments():
    """Arguments of the engine bench's case writer in the coverage run, without --out."""
    for line in UNITS.read_text().splitlines():
        parts = [part.strip() for part in line.split("|")]
        if len(parts) == 6 and parts[0] == "tse":
            words = shlex.split(parts[4])
            if "dv/unit/tse/gen_cases.py" not in words:
                break
            words = words[words.index("dv/unit/tse/gen_cases.py") + 1:]
            if "--out" in words:
                index = words.index("--out")
                del words[index : index + 2]
            return words
    raise ValueError(f"{UNITS.relative_to(ROOT)} has no tse bench whose stimulus comes from gen_cases.py")


def model_counts(arguments, folder):
    """Skips and widened visits of the searches behind the written records."""
    counts = {"skips": 0, "widened": 0, "aborted_skips": 0, "aborted_widened": 0}
    searches = []
    step = tm.Search.step
    run_search = gen_cases.run_search
    vector = gen_cases.Generator.vector

    # Note each visit that only Wa admits, as kur_cov_engine does: T below 16, finite radius
    def counting_step(self):
        radius = self.radius
        widening = self.prior.widening
        length = len(self.trace)
        result = step(self)
        if len(self.trace) > length and self.trace[-1][4] == "visit":
            metric = self.trace[-1][3]
            if (widening > 0 and radius != tm.METRIC_INF and self.tuple_size < 16 and radius >= widening
                    and metric >= radius - widening):
                self.widened = getattr(self, "widened", 0) + 1
        return result

    def noting_run_search(*args, **kwargs):
        result = run_search(*args, **kwargs)
        searches.append(result[0])
        return result

    # The first search of a vector is the one written; later ones are comparisons
    def noting_vector(self, *args, **kwargs):
        searches.clear()
        result = vector(self, *args, **kwargs)
        if not searches:
            raise RuntimeError("a record was written without a search through run_search")
        counts["skips"] += searches[0].skips
        counts["widened"] += getattr(searches[0], "widened", 0)
        if kwargs.get("aborted", False):
            counts["aborted_skips"] += searches[0].skips
            counts["aborted_widened"] += getattr(searches[0], "widened", 0)
        return result

    tm.Search.step = counting_step
    gen_cases.run_search = noting_run_search
    gen_cases.Generator.vector = noting_vector
    saved = sys.argv
    sys.argv = ["gen_cases.py", "--out", str(folder)] + arguments
    try:
        code = gen_cases.main()
    finally:
        sys.argv = saved
        tm.Search.step = step
        gen_cases.run_search = run_search
        gen_cases.Generator.vector = vector
    if code != 0:
        raise RuntimeError(f"gen_cases.py ended with {code}")
    return counts


def database_count(path, label):
    """Sum of a cover point's count over the instances in a coverage file."""
    total = 0
    found = False
    for text in path.read_text(errors="replace").splitlines():
        if text.startswith("C '") and f"\x01o\x02{label}\x01" in text:
            total += int(text.rsplit(" ", 1)[1])
            found = True
    if not found:
        raise ValueError(f"{path} has no cover point {label}")
    return total


def main():
    parser = argparse.ArgumentParser(description="Engine cover point counts against the engine model")
    parser.add_argument("--database", default="build/coverage/data/unit_tse.dat",
                        help="coverage file of the engine bench's coverage run")
    args = parser.parse_args()

    try:
        database = ROOT / args.database
        rtl_skips = database_count(database, "engine_skip")
        rtl_widened = database_count(database, "engine_widened_visit")
        arguments = stimulus_arguments()
        print(f"model: gen_cases.py {' '.join(arguments)}", flush=True)
        with tempfile.TemporaryDirectory() as folder:
            model = model_counts(arguments, pathlib.Path(folder))
    except (OSError, ValueError, RuntimeError, IndexError) as error:
        report("engine counts", False, f"could not run: {error}")
        print("0 passed, 1 failed")
        return 1

    # Aborted searches end early in the RTL, so only their events may be missing
    for name, rtl, total, aborted in (
            ("visits admitted only by Wa", rtl_widened, model["widened"], model["aborted_widened"]),
            ("skipped children", rtl_skips, model["skips"], model["aborted_skips"])):
        report(name, total - aborted <= rtl <= total,
               f"RTL {rtl}, model {total} of which {aborted} in aborted vectors")
    passed = sum(RESULTS)
    print(f"{passed} passed, {len(RESULTS) - passed} failed")
    return 0 if passed == len(RESULTS) else 1


if __name__ == "__main__":
    sys.exit(main())
