import sys
from pathlib import Path

sys.path.insert(0, str(Path(__file__).resolve().parent))


def pytest_collect_file(file_path, parent):
    # Test files import helpers that sit beside them, as they do inside cocotb
    if file_path.suffix == ".py" and file_path.name.startswith("test_"):
        folder = str(file_path.parent)
        if folder not in sys.path:
            sys.path.insert(0, folder)


def pytest_terminal_summary(terminalreporter):
    stats = terminalreporter.stats
    passed = len(stats.get("passed", []))
    failed = len(stats.get("failed", [])) + len(stats.get("error", []))
    skipped = len(stats.get("skipped", []))
    line = f"{passed} passed, {failed} failed"
    if skipped:
        line += f", {skipped} skipped"
    terminalreporter.write_line(line)
