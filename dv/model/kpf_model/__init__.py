from . import decoder, format, line, predict, receiver, timing, tx
from .decoder import DecoderModel
from .line import LanePlan, LineDriver
from .predict import Predictor, SlotModel, expected_port_blocks
from .receiver import IdealReceiver
from .tx import GroupConfig, TxGroup
from .tx_framer import BlockStream, StandaloneBench, TxFramerModel
