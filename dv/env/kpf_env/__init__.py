from .apb import ApbAgent, ApbTransfer
from .base_test import KpfBaseTest
from .decoder import DecoderFront, DecoderResponder
from .env import DRAIN_CYCLES, KpfEnv
from .lanes import LaneDriver
from .monitors import BlockCycle, BlockMonitor, IrqMonitor
from .regs import REGISTERS, GroupStatus, LaneStatus, SlotStatus, address_of, grp_cfg, in_map
from .report import ErrorLog
from .scenario import ExpectedStream, Group, GroupSetup, Line, PrbsLine, Scenario
from .scoreboard import GroupCheck, Scoreboard
from .signals import CLOCK_PERIOD_PS, read_packed, timebase
from .watchdog import CycleWatchdog
