import sys
from pathlib import Path

DV = Path(__file__).resolve().parents[1]
if str(DV) not in sys.path:
    sys.path.insert(0, str(DV))
