import pytest


def pytest_configure(config):
    config.addinivalue_line("markers", "long: top-level runs of several minutes (targets and full-scale dwell)")


@pytest.hookimpl(trylast=True)
def pytest_collection_modifyitems(items):
    # Long runs are handed out first, so parallel workers do not wait on them at the end
    items.sort(key=lambda item: item.get_closest_marker("long") is None)
