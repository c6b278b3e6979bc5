import sys
from pathlib import Path

DV = Path(__file__).resolve().parents[2]
if str(DV) not in sys.path:
    sys.path.insert(0, str(DV))


def pytest_configure(config):
    config.addinivalue_line("markers", "target: long measurement, run by its own make target and not in CI")
