# =============================================================================
# conftest.py : import path of the model package
# =============================================================================

import sys
from pathlib import Path

# Import galois before dv/ joins the path. Its numba probes for an optional
# coverage module, and dv/coverage would otherwise be taken for it.
import galois  # noqa: F401

sys.path.insert(0, str(Path(__file__).resolve().parents[2]))
