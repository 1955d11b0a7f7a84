from .halo import HaloBeat, exchange_hazards, ring_wiring, run_ring
from .model import Event, Model, Result, Trace

__all__ = ["Event", "HaloBeat", "Model", "Result", "Trace", "exchange_hazards", "ring_wiring", "run_ring"]
