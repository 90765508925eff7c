import os
import sys
from pathlib import Path

import numpy as np
import pytest

sys.path.insert(0, str(Path(__file__).resolve().parents[1]))


@pytest.fixture(scope="session")
def build_dir(tmp_path_factory):
    """Folder for the compiled libjpeg helper and decoder inputs; JV_MODEL_BUILD overrides it."""
    chosen = os.environ.get("JV_MODEL_BUILD")
    if chosen:
        path = Path(chosen)
        path.mkdir(parents=True, exist_ok=True)
        return path
    return tmp_path_factory.mktemp("model")


@pytest.fixture
def rng(request):
    seed = int(os.environ.get("JV_SEED", "1"))
    return np.random.default_rng([seed, sum(request.node.name.encode())])
