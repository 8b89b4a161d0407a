"""The controller's reference model, found beside the testbench."""

import sys
from pathlib import Path

sys.path.insert(0, str(Path(__file__).resolve().parents[1] / "model"))

from mfb_vrb_model import *  # noqa: E402,F401,F403
from mfb_vrb_model import __all__  # noqa: E402,F401
from mfb_vrb_model import registers, window  # noqa: E402,F401
