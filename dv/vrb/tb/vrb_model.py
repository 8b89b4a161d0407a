"""The controller's reference model, and the bank's testbench that the system test and the clock ticker come from."""

import sys
from pathlib import Path

sys.path.insert(0, str(Path(__file__).resolve().parents[1] / "model"))
sys.path.insert(0, str(Path(__file__).resolve().parents[2] / "tb"))

from mfb_vrb_model import *  # noqa: E402,F401,F403
from mfb_vrb_model import __all__  # noqa: E402,F401
from mfb_vrb_model import registers, window  # noqa: E402,F401
