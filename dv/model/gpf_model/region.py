from dataclasses import dataclass

from .formats import PHI_HALF_TURN, PHI_TURN

LOCAL_MIN, LOCAL_MAX = -512, 511


def wrap_phi(delta):
    if delta >= PHI_HALF_TURN:
        return delta - PHI_TURN
    if delta < -PHI_HALF_TURN:
        return delta + PHI_TURN
    return delta


@dataclass(frozen=True)
class Placement:
    local_eta: int
    local_phi: int
    inside: bool
    core: bool


def place(eta, phi, config):
    local_eta = eta - config["center_eta"]
    local_phi = wrap_phi(phi - config["center_phi"])
    eta_half = config["core_eta_half"] + config["halo_eta"]
    phi_half = config["core_phi_half"] + config["halo_phi"]
    inside = (-eta_half <= local_eta < eta_half and -phi_half <= local_phi < phi_half
              and LOCAL_MIN <= local_eta <= LOCAL_MAX and LOCAL_MIN <= local_phi <= LOCAL_MAX)
    core = (inside and -config["core_eta_half"] <= local_eta < config["core_eta_half"]
            and -config["core_phi_half"] <= local_phi < config["core_phi_half"])
    return Placement(local_eta, local_phi, inside, core)


@dataclass(frozen=True)
class StoredObject:
    slot: int
    cycle: int            # cycle the object beat was received
    obj: object           # the unpacked link word
    placement: Placement
    source: str = "link"  # link, minus or plus

    @property
    def exchanged(self):
        return self.source != "link"

