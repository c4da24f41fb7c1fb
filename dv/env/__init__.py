from . import traffic  # noqa: F401
from .env import DcohEnv  # noqa: F401
