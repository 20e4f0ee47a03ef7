from . import algorithm, config, ditau, frames, generators, sums
from .block import AXI_REFUSED_DONE, Block, ModelError
from .config import *  # noqa: F401,F403
from .scenario import Scenario, ScenarioError
