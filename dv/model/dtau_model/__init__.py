from . import algorithm, config, frames, generators
from .block import Block, ModelError
from .config import *  # noqa: F401,F403
from .scenario import Scenario, ScenarioError
