# =============================================================================
# conftest.py
# Coverage switch of the unit-test builds
# =============================================================================

import sys
from pathlib import Path

REPO = Path(__file__).resolve().parents[2]
if str(REPO) not in sys.path:
    sys.path.insert(0, str(REPO))

from dv.coverage import instrument  # noqa: E402

instrument.install()
