# =============================================================================
# conftest.py : import path of the model for pytest
# =============================================================================

import os
import sys

sys.path.insert(0, os.path.dirname(__file__))
