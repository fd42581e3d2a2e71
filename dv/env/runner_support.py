"""Where test outputs go."""

import os
from pathlib import Path

REPO = Path(__file__).resolve().parents[2]


def build_dir() -> Path:
    return Path(os.environ.get("CPS_BUILD_DIR", REPO / "build"))
