import os
import re
import sys
from pathlib import Path

import pytest

sys.path.insert(0, str(Path(__file__).resolve().parent))

from common.runner import item_record, simulator  # noqa: E402

# Expected wall time of each test, used only to start the longest tests first.
# Verilator runs the tests at other speeds than the default simulator, so a
# run under SIM=verilator takes its own table where there is one.
DURATIONS = Path(__file__).resolve().parent / "durations.txt"
UNKNOWN_SECONDS = 60.0
# A test marked long that is missing from the table still starts early
UNKNOWN_LONG_SECONDS = 300.0
REGRESS_LIST = Path(__file__).resolve().parent / "regress.txt"
MUTANTS = Path(__file__).resolve().parent / "mutants" / "mutants.tsv"
PLANTED = "tests/dma/test_planted.py::"


def durations_table():
    simulator = os.environ.get("SIM", "").strip()
    table = DURATIONS.with_name(f"durations-{simulator}.txt")
    return table if simulator and table.exists() else DURATIONS


def pytest_addoption(parser):
    parser.addoption(
        "--write-durations",
        metavar="PATH",
        help="merge the wall time of every test of this run into the durations table at PATH",
    )
    parser.addoption(
        "--item-list",
        metavar="PATH",
        help="run only the pytest items listed in PATH, one node id a line",
    )


def pytest_collect_file(file_path, parent):
    # Test files import helpers that sit beside them, as they do inside cocotb
    if file_path.suffix == ".py" and file_path.name.startswith("test_"):
        folder = str(file_path.parent)
        if folder not in sys.path:
            sys.path.insert(0, folder)


# PER-LANDING SET

def read_lines(path):
    lines = []
    for line in Path(path).read_text().splitlines():
        line = line.strip()
        if line and not line.startswith("#"):
            lines.append(line)
    return lines


def mutant_items():
    items = set()
    for line in MUTANTS.read_text().splitlines():
        fields = line.split("\t")
        if line.startswith("#") or len(fields) < 7 or fields[0] == "id":
            continue
        items.add(fields[6].strip().removeprefix("dv/"))
    return items


class LandingSet:
    """Marks the items of the regress list and applies --item-list."""

    def __init__(self, config):
        self.patterns = {}
        for line in read_lines(REGRESS_LIST):
            self.patterns[line] = re.compile(".*".join(map(re.escape, line.split("*"))))
        path = config.getoption("item_list")
        self.selected = read_lines(path) if path else None

    @pytest.hookimpl(tryfirst=True)
    def pytest_collection_modifyitems(self, config, items):
        # Runs before -m deselects, so the marker counts there
        errors = []
        matched = {line: 0 for line in self.patterns}
        kept = mutant_items()
        for item in items:
            for line, pattern in self.patterns.items():
                if pattern.fullmatch(item.nodeid):
                    matched[line] += 1
                    item.add_marker("regress")
                    if item.nodeid in kept or item.nodeid.startswith(PLANTED):
                        errors.append(f"{item.nodeid} runs a mutant or a planted fault and must stay in make test")

        # A stale pattern is found only when every test file was collected
        if config.args_source == pytest.Config.ArgsSource.TESTPATHS:
            errors += [f"{REGRESS_LIST.name}: '{line}' matches no item" for line, count in matched.items() if not count]

        if self.selected is not None:
            known = {item.nodeid: item for item in items}
            for nodeid in self.selected:
                if nodeid not in known:
                    errors.append(f"--item-list: {nodeid} was not collected")
                elif known[nodeid].get_closest_marker("regress"):
                    errors.append(f"--item-list: {nodeid} is in the regress list")
            chosen = set(self.selected)
            config.hook.pytest_deselected(items=[item for item in items if item.nodeid not in chosen])
            items[:] = [item for item in items if item.nodeid in chosen]

        if errors:
            raise pytest.UsageError("\n".join(errors))


# TEST ORDER

def read_durations(path):
    table = {}
    if path.exists():
        for line in path.read_text().splitlines():
            if line.strip() and not line.startswith("#"):
                seconds, nodeid = line.split(None, 1)
                table[nodeid] = float(seconds)
    return table


@pytest.hookimpl(wrapper=True)
def pytest_collection_modifyitems(items):
    # Runs after every other ordering hook. The sort is stable, so every xdist
    # worker ends with the same order, which xdist requires.
    result = yield
    table = read_durations(durations_table())
    def expected(item):
        default = UNKNOWN_LONG_SECONDS if item.get_closest_marker("long") else UNKNOWN_SECONDS
        return table.get(item.nodeid, default)

    items.sort(key=lambda item: -expected(item))
    return result


@pytest.hookimpl(tryfirst=True, optionalhook=True)
def pytest_xdist_make_scheduler(config, log):
    if config.getvalue("dist") != "load":
        return None
    from xdist.scheduler import LoadScheduling

    class LongestFirstScheduling(LoadScheduling):
        # A worker holds the test it runs and the next one, and starts a test
        # only once it knows the next. The first pair a worker gets is
        # therefore a long test and the shortest one left, so that no long
        # test waits behind another, and later tests go out one at a time.
        def __init__(self, config, log=None):
            super().__init__(config, log)
            self.maxschedchunk = 1

        def schedule(self):
            if self.collection is not None or not self._check_nodes_have_same_collection():
                return super().schedule()
            collection = next(iter(self.node2collection.values()))
            if len(collection) < 2 * len(self.nodes):
                return super().schedule()
            self.collection = collection
            self.pending[:] = range(len(collection))
            for node in self.nodes:
                pair = [self.pending.pop(0), self.pending.pop()]
                self.node2pending[node].extend(pair)
                node.send_runtest_some(pair)
            if not self.pending:
                for node in self.nodes:
                    node.shutdown()

    return LongestFirstScheduling(config, log)


# DURATIONS TABLE

class DurationWriter:
    def __init__(self, path):
        self.path = Path(path)
        self.seconds = {}
        self.finished = set()

    def pytest_runtest_logreport(self, report):
        self.seconds[report.nodeid] = self.seconds.get(report.nodeid, 0.0) + report.duration
        if report.when == "teardown":
            self.finished.add(report.nodeid)

    def pytest_sessionfinish(self):
        # A test cut off by an interrupt keeps its old time
        table = read_durations(self.path)
        table.update({nodeid: self.seconds[nodeid] for nodeid in self.finished})
        lines = [
            "# Expected seconds of each test, from the times of earlier runs. The table",
            "# only orders the run, longest first, and nothing is checked against it.",
            "# pytest --write-durations=durations.txt merges the times of a run into it.",
        ]
        lines += [f"{seconds:.1f} {nodeid}" for nodeid, seconds in sorted(table.items(), key=lambda entry: (-entry[1], entry[0]))]
        self.path.write_text("\n".join(lines) + "\n")


# ITEM OUTCOMES
# Every item's outcome goes to its record in the build folder, where make
# mutants reads it. Under xdist the controller writes the records, from the
# reports its workers send.

def item_outcome(reports):
    for report in reports:
        if report.failed:
            return "failed" if report.when == "call" else "error"
    for report in reports:
        if hasattr(report, "wasxfail"):
            return "xfailed" if report.skipped else "xpassed"
        if report.skipped:
            return "skipped"
    return "passed"


class ItemRecorder:
    def __init__(self):
        self.simulator = simulator()
        self.reports = {}

    def pytest_runtest_logstart(self, nodeid):
        item_record(nodeid).unlink(missing_ok=True)
        self.reports[nodeid] = []

    def pytest_runtest_logreport(self, report):
        reports = self.reports.setdefault(report.nodeid, [])
        reports.append(report)
        # xdist reports a crashed worker's item in a phase of its own, with no teardown after it
        if report.when in ("setup", "call"):
            return
        path = item_record(report.nodeid)
        path.parent.mkdir(parents=True, exist_ok=True)
        partial = path.with_suffix(".part")
        partial.write_text(f"outcome {item_outcome(reports)}\nsimulator {self.simulator}\n")
        partial.replace(path)


def pytest_configure(config):
    config.pluginmanager.register(LandingSet(config), "landing-set")
    if not hasattr(config, "workerinput"):
        config.pluginmanager.register(ItemRecorder(), "item-recorder")
    path = config.getoption("write_durations")
    if path and not hasattr(config, "workerinput"):
        config.pluginmanager.register(DurationWriter(path), "duration-writer")


def pytest_terminal_summary(terminalreporter):
    stats = terminalreporter.stats
    passed = len(stats.get("passed", []))
    failed = len(stats.get("failed", [])) + len(stats.get("error", []))
    skipped = len(stats.get("skipped", []))
    line = f"{passed} passed, {failed} failed"
    if skipped:
        line += f", {skipped} skipped"
    terminalreporter.write_line(line)
