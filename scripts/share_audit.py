#!/usr/bin/env python3
"""Share verdict of a top-level share dump"""

import argparse
import sys
from fractions import Fraction

FIXED, ASSURED, NON_ASSURED, BEST_EFFORT = 0, 1, 2, 3
CLASS_NAMES = {NON_ASSURED: "non-assured", BEST_EFFORT: "best effort"}
WARM_FRAMES = 48
WINDOW_CYCLES = 64
BOUND = Fraction(5, 1000)
SMALL_IDEAL = 200
SMALL_BOUND = 1
MEAN_BOUND = Fraction(1, 10)
CAP_FILL = Fraction(995, 1000)
UNUSED_BOUND = Fraction(1, 100)


class DumpError(Exception):
    pass


class Dump:
    def __init__(self):
        self.capacity = None
        self.dba_cycle = None
        self.flip_frame = None
        self.bench_window = None
        self.overhead = {}
        self.allocs = {}
        self.maps = {}

    def map_of(self, frame):
        if frame not in self.maps:
            raise DumpError(f"grant of frame {frame} before its map line")
        return self.maps[frame]


def read_dump(path):
    """Read the map, grant, port, window, profile and alloc lines of a dump."""
    dump = Dump()
    with open(path, encoding="utf-8") as text:
        for number, line in enumerate(text, 1):
            fields = line.split()
            if not fields:
                continue
            try:
                values = [int(item) for item in fields[1:]]
            except ValueError:
                raise DumpError(f"{path}:{number}: unreadable line '{line.strip()}'") from None
            kind = fields[0]
            sizes = {"map": 3, "grant": 7, "port": 3, "window": 2, "profile": 2, "alloc": 10}
            if kind not in sizes or len(values) != sizes[kind]:
                raise DumpError(f"{path}:{number}: unreadable line '{line.strip()}'")
            if kind == "map":
                frame, fallback, _ = values
                dump.maps[frame] = {"fallback": bool(fallback), "grants": []}
            elif kind == "grant":
                frame, alloc, start, size, profile, request, ploam = values
                dump.map_of(frame)["grants"].append((alloc, start, size, profile, request, ploam))
            elif kind == "port":
                dump.capacity, dump.dba_cycle, dump.flip_frame = values
            elif kind == "window":
                dump.bench_window = tuple(values)
            elif kind == "profile":
                dump.overhead[values[0]] = values[1]
            else:
                index, klass, onu, profile, fixed, assured, maximum, weight, poll, monitored = values
                dump.allocs[index] = {"class": klass, "onu": onu, "profile": profile, "fixed": fixed,
                                      "assured": assured, "maximum": maximum, "weight": weight,
                                      "poll": poll, "monitored": monitored}
    if dump.capacity is None or not dump.allocs or not dump.overhead:
        raise DumpError(f"{path}: no port, profile or alloc lines (did the test end before its table?)")
    if sorted(dump.overhead) != [0, 1, 2, 3]:
        raise DumpError(f"{path}: profile lines {sorted(dump.overhead)}, not 0 to 3")
    return dump


def window_frames(dump, choice, first_counted=None):
    """First and last frame of the used maps in the window."""
    if first_counted is not None:
        if first_counted < 1:
            raise DumpError(f"--first {first_counted} is before the flip frame")
        first = dump.flip_frame + first_counted - 1
        return first, first + WINDOW_CYCLES * dump.dba_cycle - 1
    if choice == "bench":
        if dump.bench_window is None:
            raise DumpError("the dump has no window line")
        return dump.bench_window
    # The flip frame's job is the first of a DBA cycle and of the warm-up, and a job's map is
    # used in the next frame.
    cycles = -(-WARM_FRAMES // dump.dba_cycle)
    first_job = dump.flip_frame + cycles * dump.dba_cycle
    return first_job + 1, first_job + WINDOW_CYCLES * dump.dba_cycle


def map_words(dump, grants):
    """Grant words and overhead words of one map, bursts told apart as at the pins, and the
    overhead words of the bursts that hold a fixed grant."""
    words = 0
    overhead = 0
    fixed_overhead = 0
    previous_onu = None
    previous_end = None
    burst_profile = None
    burst_fixed = False
    for alloc, start, size, profile, _, ploam in sorted(grants, key=lambda grant: grant[1]):
        onu = dump.allocs[alloc]["onu"] if alloc in dump.allocs else None
        words += size
        if onu != previous_onu or start != previous_end:
            if burst_fixed:
                fixed_overhead += dump.overhead[burst_profile]
            overhead += dump.overhead[profile]
            burst_profile = profile
            burst_fixed = False
        if not ploam and alloc in dump.allocs and dump.allocs[alloc]["class"] == FIXED:
            burst_fixed = True
        previous_onu = onu
        previous_end = start + size
    if burst_fixed:
        fixed_overhead += dump.overhead[burst_profile]
    return words, overhead, fixed_overhead


def weighted_max_min(total, entries):
    """Exact split of total words by weight with each entry capped; entries are (key, weight, cap)."""
    ideal = {}
    left = Fraction(total)
    open_entries = sorted(entries, key=lambda entry: Fraction(entry[2], entry[1]))
    weight_left = sum(entry[1] for entry in open_entries)
    for key, weight, cap in open_entries:
        share = left * weight / weight_left
        ideal[key] = min(share, Fraction(cap))
        left -= ideal[key]
        weight_left -= weight
    return ideal


def headroom_of(dump, words, sharing, frames):
    """Words that the sharing allocations could still have taken below their maxima over the
    window, every sharing allocation being saturated in the audited tables."""
    return sum(max(0, dump.allocs[alloc]["maximum"] * frames - words[alloc]) for alloc in sharing)


def judge_class(words, ideal):
    """Bound of every allocation against its ideal, and the mean signed error below 200 words."""
    outside = []
    large_worst = Fraction(0)
    small = []
    for alloc in sorted(ideal):
        error = words[alloc] - ideal[alloc]
        if ideal[alloc] >= SMALL_IDEAL:
            relative = abs(error) / ideal[alloc]
            large_worst = max(large_worst, relative)
            if relative > BOUND:
                outside.append(alloc)
        else:
            small.append(error)
            if abs(error) > SMALL_BOUND:
                outside.append(alloc)
    mean = sum(small, Fraction(0)) / len(small) if small else Fraction(0)
    return outside, large_worst, small, mean


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("dump", help="file written by the top-level testbench with +share_dump=FILE")
    parser.add_argument("--window", choices=("rule", "bench"), default="rule",
                        help="window from the warm-up rule (default) or as the testbench opened it")
    parser.add_argument("--first", type=int, default=None,
                        help="first used map of a 64-DBA-cycle window, counting the flip frame as 1 (overrides --window)")
    parser.add_argument("--show", type=int, nargs="*", default=[], help="allocations to print")
    args = parser.parse_args()

    try:
        dump = read_dump(args.dump)
        first, last = window_frames(dump, args.window, args.first)
    except (OSError, DumpError) as problem:
        print(f"ERROR: {problem}")
        return 2
    print(f"capacity {dump.capacity}, DBA cycle {dump.dba_cycle}, flip at frame {dump.flip_frame}, "
          f"{len(dump.allocs)} allocations, overheads "
          + " ".join(str(dump.overhead[profile]) for profile in range(4)))
    print(f"window: maps used in frames {first} to {last} ({first - dump.flip_frame + 1} to "
          f"{last - dump.flip_frame + 1} counting the flip frame as 1), testbench window "
          f"{dump.bench_window if dump.bench_window else 'not written'}")

    # check the scope of the verdict
    problems = []
    missing = [frame for frame in range(first, last + 1) if frame not in dump.maps]
    if missing:
        problems.append(f"{len(missing)} maps of the window not in the dump (first {missing[0]})")
    unlisted = [(frame, alloc, profile) for frame in range(first, last + 1) if frame in dump.maps
                for alloc, _, _, profile, _, _ in dump.maps[frame]["grants"] if profile not in dump.overhead]
    if unlisted:
        frame, alloc, profile = unlisted[0]
        problems.append(f"{len(unlisted)} grants of the window name a profile without a profile line "
                        f"(first allocation {alloc} in frame {frame} on profile {profile})")
    in_class = [alloc for alloc, entry in dump.allocs.items() if entry["class"] in CLASS_NAMES]
    for alloc in in_class:
        entry = dump.allocs[alloc]
        if entry["fixed"] or entry["assured"] or entry["poll"] or entry["monitored"]:
            problems.append(f"sharing allocation {alloc} has fixed, assured, poll or monitored settings")
    if problems:
        for problem in problems:
            print(f"ERROR: {problem}")
        return 2

    # leave weight 0 out of the split
    sharing = [alloc for alloc in in_class if dump.allocs[alloc]["weight"] > 0]
    weightless = [alloc for alloc in in_class if dump.allocs[alloc]["weight"] == 0]
    if weightless:
        print(f"{len(weightless)} non-assured or best-effort allocations of weight 0 left out of the split "
              f"(first {weightless[0]})")

    # add up the words of the window
    words = {alloc: 0 for alloc in dump.allocs}
    fixed_short = 0
    fixed_words = 0
    unknown = 0
    ploam_words = 0
    fallbacks = 0
    granted = 0
    overhead = 0
    fixed_overhead = 0
    for frame in range(first, last + 1):
        used = dump.maps[frame]
        fallbacks += used["fallback"]
        frame_words, frame_overhead, frame_fixed_overhead = map_words(dump, used["grants"])
        granted += frame_words
        overhead += frame_overhead
        fixed_overhead += frame_fixed_overhead
        per_alloc = {}
        for alloc, _, size, _, _, ploam in used["grants"]:
            if ploam:
                ploam_words += size
            elif alloc not in dump.allocs:
                unknown += size
            else:
                per_alloc[alloc] = per_alloc.get(alloc, 0) + size
        for alloc, size in per_alloc.items():
            words[alloc] += size
        fixed_words += sum(size for alloc, size in per_alloc.items() if dump.allocs[alloc]["class"] == FIXED)
        for alloc, entry in dump.allocs.items():
            if entry["class"] == FIXED and per_alloc.get(alloc, 0) != entry["fixed"]:
                fixed_short += 1
    frames = last - first + 1
    print(f"{frames} maps, {fallbacks} fallback, {granted} grant words, {overhead} overhead words, "
          f"{ploam_words} PLOAM words, {unknown} words of allocations outside the table, "
          f"{fixed_short} fixed grants not equal to their rate")

    # split the words of each sharing class
    class_words = {}
    ideals = {}
    for klass in CLASS_NAMES:
        members = [alloc for alloc in sharing if dump.allocs[alloc]["class"] == klass]
        class_words[klass] = sum(words[alloc] for alloc in members)
        entries = [(alloc, dump.allocs[alloc]["weight"], dump.allocs[alloc]["maximum"] * frames)
                   for alloc in members]
        ideals[klass] = weighted_max_min(class_words[klass], entries) if members else {}
    sharing_words = class_words[NON_ASSURED] + class_words[BEST_EFFORT]

    # A non-assured allocation below 99.5% of its cap gives best effort an ideal of zero.
    below_cap = [alloc for alloc in ideals[NON_ASSURED]
                 if words[alloc] < CAP_FILL * dump.allocs[alloc]["maximum"] * frames]
    bound_failed = False
    zero_failed = False
    small_errors = []
    for klass, name in CLASS_NAMES.items():
        if not ideals[klass]:
            continue
        if klass == BEST_EFFORT and below_cap:
            share = Fraction(class_words[klass], sharing_words) if sharing_words else Fraction(0)
            verdict = "within" if share <= BOUND else "above"
            zero_failed = share > BOUND
            print(f"{name}: {len(ideals[klass])} allocations, {class_words[klass]} words, ideal 0 while "
                  f"{len(below_cap)} non-assured allocations are below 99.5% of their caps, "
                  f"{float(100 * share):.3f}% of the sharing words, {verdict} 0.5%")
            continue
        if klass == BEST_EFFORT:
            print(f"{name}: judged by the split, because no non-assured allocation is below 99.5% of its cap")
        outside, large_worst, small, mean = judge_class(words, ideals[klass])
        worst_words = max((abs(error) for error in small), default=Fraction(0))
        small_errors += small
        bound_failed |= bool(outside)
        print(f"{name}: {len(ideals[klass])} allocations, {class_words[klass]} words, "
              f"{len(outside)} outside their bounds, worst {float(100 * large_worst):.3f}% over "
              f"{len(ideals[klass]) - len(small)} of 200 words or more, {len(small)} below with worst "
              f"{float(worst_words):.3f} words and a mean signed error of {float(mean):.3f} words")
        for alloc in outside:
            error = words[alloc] - ideals[klass][alloc]
            print(f"  allocation {alloc} (weight {dump.allocs[alloc]['weight']}, maximum "
                  f"{dump.allocs[alloc]['maximum']}): {words[alloc]} words, ideal "
                  f"{float(ideals[klass][alloc]):.1f}, {float(error):+.1f} words "
                  f"({float(100 * error / ideals[klass][alloc]) if ideals[klass][alloc] else 0:+.3f}%)")

    # hold the mean signed error below 200 words over the whole table
    mean = sum(small_errors, Fraction(0)) / len(small_errors) if small_errors else Fraction(0)
    mean_failed = abs(mean) > MEAN_BOUND
    print(f"table: {len(small_errors)} allocations below 200 words of ideal, mean signed error "
          f"{float(mean):.4f} words ({'within' if abs(mean) <= MEAN_BOUND else 'above'} 0.1)")

    # count the words of CAPACITY without a grant or an overhead
    unused = dump.capacity * frames - granted - overhead
    if sharing_words:
        share_text = f"{float(100 * Fraction(unused, sharing_words)):.3f}% of the {sharing_words} sharing words"
    else:
        share_text = "no sharing word granted"
    print(f"unused: {unused} of {dump.capacity * frames} words of CAPACITY without a grant or an overhead "
          f"({float(100 * Fraction(unused, dump.capacity * frames)):.3f}%), {share_text}")

    # Take the class words as CAPACITY less the fixed words and the overheads of the bursts that
    # hold a fixed grant, because the sharing classes pay only the overheads of their own bursts.
    class_total = dump.capacity * frames - fixed_words - fixed_overhead - ploam_words

    # charge the unused words only up to what the sharing allocations left below their maxima
    if sharing:
        headroom = headroom_of(dump, words, sharing, frames)
        charged = min(unused, headroom)
        headroom_text = f"{headroom} words below the maxima of {len(sharing)} sharing allocations"
    else:
        charged = unused
        headroom_text = "not formed, no sharing allocation of weight above 0, every unused word charged"
    if sharing_words:
        charged_share = Fraction(charged, sharing_words)
    else:
        # With no sharing word granted, any charged word misses the bound.
        charged_share = Fraction(1) if charged > 0 else Fraction(0)
    class_share = Fraction(charged, class_total) if class_total > 0 else Fraction(1)
    print(f"class words: {class_total} ({fixed_words} fixed words and {fixed_overhead} overhead words of "
          f"fixed bursts taken off)")
    print(f"unused charge: unused {unused}, headroom {headroom_text}, charged {charged}, class words "
          f"{class_total} ({float(100 * class_share):.3f}% of the class words, "
          f"{float(100 * charged_share):.3f}% of the sharing words)")
    unused_failed = charged_share >= UNUSED_BOUND or class_share >= UNUSED_BOUND

    for alloc in args.show:
        entry = dump.allocs.get(alloc)
        if entry is None:
            print(f"allocation {alloc}: not in the table")
            continue
        ideal = ideals.get(entry["class"], {}).get(alloc)
        ideal_text = f"ideal {float(ideal):.1f}" if ideal is not None else "no ideal"
        print(f"allocation {alloc} (class {entry['class']}, ONU {entry['onu']}, weight {entry['weight']}, "
              f"maximum {entry['maximum']}): {words[alloc]} words, {ideal_text}")

    # give each rule its own result
    results = [("bound", bound_failed), ("best effort", zero_failed), ("mean", mean_failed),
               ("unused", unused_failed)]
    print("rules: " + ", ".join(f"{name} {'FAIL' if failed else 'PASS'}" for name, failed in results))
    failed = any(failed for _, failed in results)
    print("share verdict: " + ("FAIL" if failed else "PASS"))
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
