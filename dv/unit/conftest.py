# =============================================================================
# conftest.py
# Coverage switch and run order of the unit tests
# =============================================================================

import sys
from pathlib import Path

REPO = Path(__file__).resolve().parents[2]
if str(REPO) not in sys.path:
    sys.path.insert(0, str(REPO))

from dv.coverage import instrument  # noqa: E402

instrument.install()

# Relative run time of the tests of each folder, build included. pytest-xdist
# hands the tests out in collection order, so the longest start first and do
# not set the end time.
FOLDER_COST = {
    "store_buffer": 4,
    "bus":          3,
    "checkpoint":   3,
    "ingress":      2,
    "control":      2,
    "signature":    2,
    "rollback_seq": 2,
}


def pytest_collection_modifyitems(items):
    items.sort(key=lambda item: -FOLDER_COST.get(item.path.parent.name, 1))
