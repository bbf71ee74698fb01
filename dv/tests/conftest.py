# Markers of the project's Python tests
def pytest_configure(config):
    config.addinivalue_line("markers", "sweep: long sweep over starting phases")
