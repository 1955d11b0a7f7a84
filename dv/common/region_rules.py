from dataclasses import dataclass

from cocotb.triggers import ClockCycles, FallingEdge, Timer

from common.runner import start_clock

PHI_HALF_TURN = 720
PHI_TURN = 1440
LOCAL_MIN, LOCAL_MAX = -512, 511


@dataclass(frozen=True)
class Geometry:
    center_eta: int = 0
    center_phi: int = 0
    core_eta_half: int = 172
    core_phi_half: int = 80
    halo_eta: int = 72
    halo_phi: int = 72


DEFAULT_GEOMETRY = Geometry()


# REGION RULES
def signed(value, width):
    value &= (1 << width) - 1
    return value - (1 << width) if value >> (width - 1) else value


def wrap(d):
    if d >= PHI_HALF_TURN:
        return d - PHI_TURN
    if d < -PHI_HALF_TURN:
        return d + PHI_TURN
    return d


def locate(eta, phi, geo):
    """Return (inside, core, local eta, local phi) of a global position."""
    local_eta = eta - geo.center_eta
    local_phi = wrap(phi - geo.center_phi)
    eta_half = geo.core_eta_half + geo.halo_eta
    phi_half = geo.core_phi_half + geo.halo_phi
    inside = (
        -eta_half <= local_eta < eta_half
        and -phi_half <= local_phi < phi_half
        and LOCAL_MIN <= local_eta <= LOCAL_MAX
        and LOCAL_MIN <= local_phi <= LOCAL_MAX
    )
    core = (
        -geo.core_eta_half <= local_eta < geo.core_eta_half
        and -geo.core_phi_half <= local_phi < geo.core_phi_half
    )
    return inside, core, local_eta, local_phi


def global_position(local_eta, local_phi, geo):
    return local_eta + geo.center_eta, wrap(local_phi + geo.center_phi)


# UNIT TESTBENCH
def geometry_inputs(geo):
    return {
        "center_eta_i": geo.center_eta & 0xFFF,
        "center_phi_i": geo.center_phi & 0x7FF,
        "core_eta_half_i": geo.core_eta_half,
        "core_phi_half_i": geo.core_phi_half,
        "halo_eta_i": geo.halo_eta,
        "halo_phi_i": geo.halo_phi,
    }


def drive(dut, values):
    for name, value in values.items():
        getattr(dut, name).value = value


def read(dut, name):
    value = getattr(dut, name).value
    return value.to_unsigned() if hasattr(value, "to_unsigned") else int(value)


async def reset(dut, idle):
    """Drive the idle inputs, hold reset for three cycles and release it at a falling edge."""
    drive(dut, idle)
    dut.rst_ni.value = 0
    await Timer(1, "ns")
    dut.reset_hold.value = 0
    start_clock(dut.clk_i)
    await ClockCycles(dut.clk_i, 3)
    await FallingEdge(dut.clk_i)
    dut.rst_ni.value = 1
