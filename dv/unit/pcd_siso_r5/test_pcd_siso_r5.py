import sys
from pathlib import Path

sys.path.insert(0, str(Path(__file__).resolve().parents[1] / "pcd_siso_r7"))

from siso_tests import *  # noqa: E402,F401,F403
