"""Novara-SPS reference model"""

from .config import Config
from .model import Model, Results
from .plan import compute_plan

__all__ = ["Config", "Model", "Results", "compute_plan"]
