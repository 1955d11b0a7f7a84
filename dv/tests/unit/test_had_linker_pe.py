import random

import cocotb
from cocotb.triggers import FallingEdge, Timer

from common.fields import CLUSTER, HAD_LINK, SLOT
from common.runner import run_cocotb, start_clock, watchdog

INDEX = 5  # cluster slot of the element under test
LIMIT_BITS = 16
CYCLES = 4000
RESETS = (0, 700, 1701, 2950)  # cycles with rst_ni low for one cycle, traffic right after each
LOCAL_MIN, LOCAL_MAX = -512, 511

TIME_ZERO_PLUSARGS = ["+verilator+rand+reset+1"]


class Element:
    """Cycle reference of one element: track stage, cluster load, distance stage, running best."""

    def __init__(self):
        self.reset()

    def reset(self):
        self.track = dict(slot=0, valid=0, eta=0, phi=0)
        self.cluster = dict(valid=0, eta=0, phi=0)
        self.near = False  # no valid track is held, so nothing can be taken
        self.dr2 = 0
        self.best = (0, 0, 0)  # dr2, linked, cluster

    def clock(self, inputs):
        track, cluster = self.track, self.cluster

        # RUNNING BEST, one cycle behind its track
        if self.near and self.dr2 < inputs["best_dr2"]:
            best = (self.dr2, 1, INDEX)
        else:
            best = (inputs["best_dr2"], inputs["best_linked"], inputs["best_cluster"])

        # DISTANCE
        near, dr2 = False, 0
        if track["valid"] and cluster["valid"]:
            dr2 = (track["eta"] - cluster["eta"]) ** 2 + (track["phi"] - cluster["phi"]) ** 2
            near = dr2 < 1 << LIMIT_BITS

        # TRACK AND CLUSTER STAGES
        slot = inputs["slot"]
        self.track = dict(slot=slot, valid=slot["active"] & inputs["valid"], eta=inputs["eta"], phi=inputs["phi"])
        if slot["active"] and slot["first"]:
            self.cluster = dict(valid=inputs["had_valid"], eta=inputs["had"]["eta"], phi=inputs["had"]["phi"])
        self.near, self.dr2, self.best = near, dr2, best


def random_inputs(rng, cycle):
    slot = rng.randrange(32)
    active = rng.random() < 0.8
    # Positions near the cluster, so that links and far pairs both occur
    center = (rng.randint(-40, 40), rng.randint(-40, 40))
    spread = rng.choice((4, 30, 200, 600))

    def position(base):
        return max(LOCAL_MIN, min(LOCAL_MAX, base + rng.randint(-spread, spread)))

    linked = rng.getrandbits(1)
    return dict(
        slot=dict(active=int(active), first=int(active and (slot == 0 or rng.random() < 0.05)),
                  last=int(active and slot == 31), slot=slot),
        valid=int(rng.random() < 0.85), eta=position(center[0]), phi=position(center[1]),
        best_dr2=rng.choice((0, 1, rng.randrange(1 << LIMIT_BITS), (1 << LIMIT_BITS) - 1, 2101)),
        best_linked=linked, best_cluster=rng.randrange(INDEX) if linked else 0,  # an unlinked best holds 0
        had=dict(pt=rng.getrandbits(16), eta=position(0), phi=position(0), core=rng.getrandbits(1),
                 quality=rng.getrandbits(4)),
        had_valid=int(rng.random() < 0.8),
    )


def drive(dut, inputs):
    dut.trk_slot_i.value = SLOT.pack(inputs["slot"])
    dut.trk_valid_i.value = inputs["valid"]
    dut.trk_eta_i.value = inputs["eta"] & 0x3FF
    dut.trk_phi_i.value = inputs["phi"] & 0x3FF
    dut.best_dr2_i.value = inputs["best_dr2"]
    dut.best_link_i.value = HAD_LINK.pack({"linked": inputs["best_linked"], "cluster": inputs["best_cluster"]})
    dut.had_i.value = CLUSTER.pack(inputs["had"])
    dut.had_valid_i.value = inputs["had_valid"]


@cocotb.test()
async def element_traffic(dut):
    """Random tracks, clusters and incoming bests from the first cycle after every reset."""
    rng = random.Random(cocotb.RANDOM_SEED)
    reference = Element()
    dut.rst_ni.value = 0
    drive(dut, random_inputs(rng, 0))
    await Timer(1, "ns")
    start_clock(dut.clk_i)
    cocotb.start_soon(watchdog(dut.clk_i, CYCLES + 50, "hadronic linker element"))

    errors, taken = [], 0
    for cycle in range(CYCLES):
        await FallingEdge(dut.clk_i)
        got = (dut.best_dr2_o.value.to_unsigned(), HAD_LINK.unpack(dut.best_link_o.value.to_unsigned()))
        want = reference.best
        if cycle > 0 and (got[0], got[1]["linked"], got[1]["cluster"]) != want:
            errors.append(f"cycle {cycle}: best ({got[0]}, {got[1]}), expected {want}")
        if cycle > 0 and int(dut.trk_valid_o.value) != reference.track["valid"]:
            errors.append(f"cycle {cycle}: trk_valid_o {dut.trk_valid_o.value}, expected {reference.track['valid']}")

        # A low rst_ni at this edge resets both sides, and traffic goes on in the next cycle
        inputs = random_inputs(rng, cycle)
        drive(dut, inputs)
        if cycle in RESETS:
            dut.rst_ni.value = 0
            reference.reset()
        else:
            dut.rst_ni.value = 1
            taken += int(reference.near and reference.dr2 < inputs["best_dr2"])
            reference.clock(inputs)
        if len(errors) > 20:
            break

    assert not errors, f"{len(errors)} mismatches:\n" + "\n".join(errors)
    assert taken > 50, f"only {taken} takes, the stimulus misses the element"
    dut._log.info("checked %d cycles, %d takes, %d resets", CYCLES, taken, len(RESETS))


def test_had_linker_pe():
    run_cocotb(
        name="link/unit_had_linker_pe",
        toplevel="gpf_had_linker_pe",
        test_module="test_had_linker_pe",
        filelist=None,
        sources=["rtl/gpf_pkg.sv", "rtl/gpf_had_linker_pe.sv"],
        parameters={"Index": INDEX},
        build_args=["-j", "2"],
        plusargs=TIME_ZERO_PLUSARGS,
    )
