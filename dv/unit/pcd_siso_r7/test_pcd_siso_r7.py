from siso_tests import *  # noqa: F401,F403
