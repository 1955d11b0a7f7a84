from .halo import HaloBeat, exchange_hazards, ring_wiring, run_ring
from .model import Event, Model, Result, Trace
from .spy import SpyUnpredictable, Word

__all__ = ["Event", "HaloBeat", "Model", "Result", "SpyUnpredictable", "Trace", "Word", "exchange_hazards",
           "ring_wiring", "run_ring"]
