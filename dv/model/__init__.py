from .spec import *  # noqa: F401,F403
from .atomics import execute_atomic, atomic_form_ok, operand_fields  # noqa: F401
from .windows import Window, WindowSet  # noqa: F401
from .reference import DcohModel, Expect, Request, initial_line  # noqa: F401
from .host_cache import HostCache  # noqa: F401
