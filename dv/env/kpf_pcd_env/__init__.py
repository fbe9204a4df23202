from kpf_model.pcd_regs import COUNTERS, IRQ_PROTO, IRQ_UNCORR, REGISTERS, address_of, pack_table, register_name

from .base_test import LATENCY_BOUND, PcdBaseTest
from .env import PcdEnv
from .lockstep import LockStep, OutputMonitor, ResetPlan, Scoreboard
from kpf_tx_env.stimulus import AlwaysValid, GapValid, RandomValid

from .stimulus import Beat, BlockMaker, Idle, InputQueue, Until, block_items
