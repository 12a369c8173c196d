def pytest_configure(config):
    config.addinivalue_line("markers", "long: top-level runs of several minutes (targets and full-scale dwell)")
