from .base_test import TxBaseTest, group
from .env import TxEnv
from .lockstep import LockStep
from .stimulus import (
    AllReady,
    AlwaysValid,
    GapValid,
    HeldLow,
    LaneDifference,
    NeverValid,
    PhyReady,
    RandomValid,
    WindowValid,
    phy_lanes,
)
