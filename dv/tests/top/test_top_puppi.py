import logging
import os
import zlib
from collections import Counter
from dataclasses import dataclass

import cocotb
import numpy as np
import pytest
from gpf_model import Model, Trace, generator

from . import puppi_reference as reference
from .checks import split_frames
from .env import LATENCY_LIMIT
from .registers import REG
from .traffic import FIRST_BX, first_phase0, rng_for, run_module, start

ACCURACY_NEUTRALS = 10_000
ACCURACY_EVENTS = 11_000
ACCURACY_TARGET = 0.99
RANGE_NEUTRALS = 2_000
RANGE_EVENTS = 2_300
TOLERANCE = 2  # 1/256 units
SURVIVOR_LIMIT = 46
WEIGHT_ONE = 256
WEIGHT_LOG_PLUSARG = "gpf_weight_log"
WEIGHT_LOG = "puppi_weights.log"  # in the run folder of the simulation

ADDRESS = REG

NEUTRAL_IDS = (0, 1)
HAD_BASE, EM_BASE = 32, 56
COMMIT_LEAD = 64  # cycles from the start-up commit to the first header
COMMIT_EVENTS = 80
COMMIT_SPACING = 15  # events between commits, more than COMMIT_BUSY lasts

# Thresholds at their lowest, CHS on to keep the charged survivors few
LOWEST_THRESHOLDS = {
    "SUPPRESS": 0x0000_0001,
    "THR_HADRON": 0,
    "THR_ELECTRON": 0,
    "THR_MUON": 0,
    "THR_NEUTRAL": 0,
    "THR_PHOTON": 0,
}


# Median and RMS registers over which the accuracy target is claimed, 1/256 units
MEDIAN_RANGE = (640, 1920)
RMS_RANGE = (256, 1024)
MEDIAN_MIDDLE = sum(MEDIAN_RANGE) // 2
RMS_MIDDLE = sum(RMS_RANGE) // 2

# (median, rms) written to every band
RANGE_SETTINGS = {
    "middle": (MEDIAN_MIDDLE, RMS_MIDDLE),
    "low_median": (MEDIAN_RANGE[0], RMS_MIDDLE),
    "high_median": (MEDIAN_RANGE[1], RMS_MIDDLE),
    "small_rms": (MEDIAN_MIDDLE, RMS_RANGE[0]),
    "large_rms": (MEDIAN_MIDDLE, RMS_RANGE[1]),
}

# Core from global eta 278 to 622, so the neutrals fall in bands 0, 1 and 2
RANGE_CENTER_ETA = 450

# (median, rms) of bands 0 to 3, each pair inside the range and unlike the others in both values
BAND_SETTINGS = ((640, 768), (1024, 256), (1408, 1024), (1792, 512))
BANDS_EVENTS = 1_200
BANDS_PARTIAL_NEEDED = 100  # partially weighted neutrals per band

# Core from global eta 260 to 780 across every band edge, the halo out to 188 and 852
BANDS_CENTER_ETA = 520
BANDS_CORE_ETA_HALF = 260

PROFILE_CENTERS = (0, 460, 630, 900)
PROFILE_EVENTS = 1_500


def suppress(chs_enable, weight_threshold):
    return (chs_enable & 1) | (weight_threshold & 0x1FF) << 16


def puppi_r2(rmin_sq, r0_sq):
    return (rmin_sq & 0xFFFF) | (r0_sq & 0xFFFF) << 16


def region_center(center_eta, center_phi=0):
    return (center_eta & 0xFFF) | (center_phi & 0x7FF) << 16


def region_core(core_eta_half, core_phi_half):
    return (core_eta_half & 0x1FF) | (core_phi_half & 0x1FF) << 16


def band_settings(median, rms):
    settings = {f"PUPPI_MEDIAN{band}": median & 0xFFFF for band in range(4)}
    settings.update({f"PUPPI_RMS{band}": rms for band in range(4)})
    return settings


# CONFIGURATION

async def commit_settings(env, settings):
    for name, value in settings.items():
        await env.write(ADDRESS[name], value)
    await env.write(ADDRESS["COMMIT"], 1)


async def start_configured(dut, name, events, settings):
    """Start the block, commit settings while nothing is in flight and return the first phase 0."""
    env = await start(dut, name, events + 4)
    await commit_settings(env, settings)
    await env.read(ADDRESS["STATUS"])
    return env, max(first_phase0(env), env.cycle + COMMIT_LEAD)


# EVENTS

def physics_events(source, count, rng):
    """Pile-up spread in z0, collimated jets and isolated leptons, in random order."""
    makers = (source.pileup, source.jets, source.leptons)
    choices = rng.choice(len(makers), size=count, p=[0.5, 0.4, 0.1])
    return [makers[choice](bx) for choice, bx in zip(choices, generator.bx_sequence(FIRST_BX, count))]


# FRAME TO MODEL MAPPING

def written_pairs(env):
    """(observed words, model event) of every written frame of the final segment."""
    problems = []
    frames, _ = split_frames(env.segment.out, problems.append, final=True)
    written = [event for event in env.results[-1].events if event.words is not None]
    pairs = [([data for _, data in frame], event) for frame, event in zip(frames, written)]
    return pairs, problems


def neutral_cluster(event, index):
    """The stored cluster behind a neutral input index, and the neutral's id."""
    if index >= EM_BASE:
        return event.objects["EM"][index - EM_BASE], 1
    return event.objects["HAD"][index - HAD_BASE], 0


def neutral_signature(event, index):
    """Output (id, eta, phi, quality) of a neutral, from the link word of its cluster."""
    stored, pid = neutral_cluster(event, index)
    cluster = stored.obj
    phi = cluster.phi - 1440 if cluster.phi >= 720 else cluster.phi + 1440 if cluster.phi < -720 else cluster.phi
    return pid, cluster.eta, phi, cluster.quality


def word_signature(word):
    eta = (word >> 14) & 0xFFF
    phi = (word >> 26) & 0x7FF
    eta = eta - 0x1000 if eta & 0x800 else eta
    phi = phi - 0x800 if phi & 0x400 else phi
    return (word >> 37) & 7, eta, phi, (word >> 48) & 0xF


def emitted_neutral_weights(words, event):
    """Hardware weight per input index for the neutral words of one frame, and the words matching none."""
    emitted = (words[0] >> 24) & 0x7F
    by_signature = {}
    for neutral in event.neutrals:
        index = neutral["index"]
        by_signature.setdefault(neutral_signature(event, index), []).append(neutral)
    weights, unmatched = {}, []
    for word in words[1:1 + min(emitted, SURVIVOR_LIMIT)]:
        signature = word_signature(word)
        if signature[0] not in NEUTRAL_IDS:
            continue
        choices = [neutral for neutral in by_signature.get(signature, []) if neutral["index"] not in weights]
        if not choices:
            unmatched.append(word)
            continue

        # Two clusters of one kind at one position are told apart by the model weight
        hardware = (word >> 40) & 0xFF
        exact = [neutral for neutral in choices if min(255, neutral["weight"]) == hardware]
        weights[(exact or choices)[0]["index"]] = hardware
    return weights, unmatched


# DESIGN WEIGHTS

def monitored_weights(events):
    """Design weight per (event number, input index), read from the log of the weight unit's monitor."""
    path = cocotb.plusargs.get(WEIGHT_LOG_PLUSARG)
    assert path, f"no +{WEIGHT_LOG_PLUSARG} plusarg, so the weight monitor wrote nothing"
    crossings, weights, duplicates = [], {}, []
    with open(path) as log:
        for line in log:
            kind, *fields = line.split()
            if kind == "event" and len(fields) == 2:
                number, bx = map(int, fields)
                assert number == len(crossings), f"weight log: event {number} follows event {len(crossings) - 1}"
                crossings.append(bx)
            elif kind == "neutral" and len(fields) == 7:
                number, _, _, index, _, weight, _ = map(int, fields)
                if (number, index) in weights:
                    duplicates.append((number, index))
                weights[(number, index)] = weight
            else:
                raise AssertionError(f"weight log: unparsed line {line!r}")

    # The monitor must have seen exactly the model's events and neutrals
    assert not duplicates, f"weight log: input index {duplicates[0][1]} twice in event {duplicates[0][0]}"
    assert len(crossings) == len(events), (f"the weight monitor saw {len(crossings)} events, "
                                           f"the model built {len(events)}")
    wrong_bx = [number for number, event in enumerate(events) if crossings[number] != event.bx]
    assert not wrong_bx, (f"weight log: event {wrong_bx[0]} has crossing {crossings[wrong_bx[0]]}, "
                          f"the model's event {events[wrong_bx[0]].bx}")
    built = {(number, neutral["index"]) for number, event in enumerate(events) for neutral in event.neutrals}
    assert len(weights) == len(built), f"the weight monitor saw {len(weights)} neutrals, the model built {len(built)}"
    assert set(weights) == built, f"monitored neutrals differ from the model's: {sorted(set(weights) ^ built)[:5]}"
    return weights


def model_weights(events):
    return {(number, neutral["index"]): neutral["weight"] for number, event in enumerate(events)
            for neutral in event.neutrals}


def check_frame_weights(pairs, events, weights, log):
    """Every neutral word of a written frame carries the monitored weight, so the monitor watches the real stream."""
    numbers = {id(event): number for number, event in enumerate(events)}
    checked, wrong, unmatched = 0, [], []
    for words, event in pairs:
        number = numbers[id(event)]
        emitted, stray = emitted_neutral_weights(words, event)
        unmatched += [(number, word) for word in stray]
        for index, weight in emitted.items():
            checked += 1
            if min(255, weights[(number, index)]) != weight:
                wrong.append((number, index, weights[(number, index)], weight))
    for number, word in unmatched:
        log.error("frame %d: neutral word 0x%016x matches no neutral of the model", number, word)
    for number, index, monitored, framed in wrong[:20]:
        log.error("event %d index %d: monitored weight %d, frame weight %d", number, index, monitored, framed)
    assert not unmatched, f"{len(unmatched)} emitted neutral words match no neutral of the model"
    assert not wrong, f"{len(wrong)} of {checked} emitted neutrals differ from the monitored weight"
    return checked


# ACCURACY

@dataclass
class Neutral:
    number: int
    phase0: int
    index: int
    band: int
    weight: int
    expected: float      # float64 weight, 0 to 1
    alpha: float | None

    @property
    def partial(self):
        return 0.0 < self.expected < 1.0

    @property
    def miss(self):
        return not reference.within(self.weight, self.expected, TOLERANCE)


def compare(events, weights):
    """Every neutral's weight against the float64 evaluation, with the band checked against the model."""
    neutrals = []
    for number, event in enumerate(events):
        config = event.config
        lanes = reference.event_lanes(event.objects["TRK"], event.vertex_z0, config)
        for neutral in event.neutrals:
            index = neutral["index"]
            stored, _ = neutral_cluster(event, index)
            global_eta = stored.placement.local_eta + config["center_eta"]
            band = reference.band_of(global_eta, config["band_edge"])
            assert band == neutral["band"], f"event {number} index {index}: band {band}, the model's {neutral['band']}"
            expected = reference.neutral_reference(stored.placement.local_eta, stored.placement.local_phi,
                                                   global_eta, lanes, config)
            neutrals.append(Neutral(number, event.phase0, index, band, weights[(number, index)], expected.weight,
                                    expected.alpha))
    return neutrals


def fraction_within(neutrals):
    return sum(1 for neutral in neutrals if not neutral.miss) / len(neutrals) if neutrals else 0.0


def report(log, label, group, neutrals):
    misses = sum(1 for neutral in neutrals if neutral.miss)
    fraction = fraction_within(neutrals)
    log.info("MEASURE %s %s neutrals=%d within=%d misses=%d fraction=%.5f", label, group, len(neutrals),
             len(neutrals) - misses, misses, fraction)
    return fraction


def evaluate(events, weights, log, label, source="design"):
    """Print the figures over all neutrals and over the partially weighted ones, and every miss."""
    neutrals = compare(events, weights)
    partial = [neutral for neutral in neutrals if neutral.partial]
    registers = sorted({(tuple(event.config["puppi_median"]), tuple(event.config["puppi_rms"])) for event in events})
    bands = Counter(neutral.band for neutral in neutrals)
    log.info("MEASURE %s source=%s median,rms=%s neutrals_per_band=%s", label, source, registers,
             dict(sorted(bands.items())))
    report(log, label, "all", neutrals)
    partial_fraction = report(log, label, "partial", partial)
    for neutral in neutrals:
        if neutral.miss:
            alpha_text = "none" if neutral.alpha is None else f"{neutral.alpha:.4f}"
            log.info("MISS event=%d phase0=%d index=%d band=%d partial=%d source=%s weight=%d float64=%.3f "
                     "alpha=%s", neutral.number, neutral.phase0, neutral.index, neutral.band, neutral.partial,
                     source, neutral.weight, neutral.expected * WEIGHT_ONE, alpha_text)

    # The requirement bounds all neutrals, so a partial figure under the target alone is reported and passes
    if partial_fraction < ACCURACY_TARGET and fraction_within(neutrals) >= ACCURACY_TARGET:
        log.warning("MEASURE %s partial_shortfall fraction=%.5f target=%.2f EXPECTED SHORTFALL on partially "
                    "weighted neutrals only. The target is over all neutrals and is met, so the run passes.",
                    label, partial_fraction, ACCURACY_TARGET)
    return neutrals


def check_latency(summary):
    latency = summary[-1]["latency"]
    assert isinstance(latency, int), f"latency not fixed: {latency}"
    assert latency <= LATENCY_LIMIT, f"latency {latency} above the limit of {LATENCY_LIMIT}"


async def finish_collecting(env, min_frames):
    """Run the bit-exact checks and keep their failure, so that the PUPPI figures are still reported."""
    try:
        return await env.finish(min_frames=min_frames), None
    except AssertionError as error:
        return None, error


def check_accuracy(events, weights, log, label="puppi_accuracy", needed=ACCURACY_NEUTRALS, source="design"):
    truncated = [event.phase0 for event in events if event.truncated]
    neutrals = evaluate(events, weights, log, label, source)
    assert not truncated, f"{len(truncated)} events truncated, first at phase 0 {truncated[0]}"
    assert len(neutrals) >= needed, f"only {len(neutrals)} neutrals in the run, {needed} needed"
    fraction = fraction_within(neutrals)
    misses = sum(1 for neutral in neutrals if neutral.miss)
    assert fraction >= ACCURACY_TARGET, (f"{misses} of {len(neutrals)} neutrals beyond {TOLERANCE}/256 "
                                         f"({fraction:.4%} within)")
    return neutrals


def design_weights(env, log):
    """Monitored weights of the final segment, checked against the frames."""
    events = env.results[-1].events
    pairs, problems = written_pairs(env)
    assert not problems, f"frame split: {problems[0]}"
    weights = monitored_weights(events)
    emitted = check_frame_weights(pairs, events, weights, log)
    model = model_weights(events)
    differ = [key for key, weight in weights.items() if weight != model[key]]
    log.info("MEASURE %s monitored_neutrals=%d in_frames=%d differ_from_model=%d", env.name, len(weights), emitted,
             len(differ))
    return events, weights


async def accuracy_run(dut, name, rng, events, settings, geometry=None, needed=ACCURACY_NEUTRALS):
    """Generated physics events through the block, bit-exact against the model, weights against float64."""
    env, phase0 = await start_configured(dut, name, events + 1, settings)
    source = generator.Generator("mixed", geometry=geometry)
    stimulus = physics_events(source, events + 1, rng)
    env.plan(generator.stream(stimulus, phase0, generator.random_lags(source.rng, len(stimulus))), exact=True)
    summary, bit_exact_error = await finish_collecting(env, events)

    built, weights = design_weights(env, env.log)
    check_accuracy(built, weights, env.log, name, needed)
    if bit_exact_error is not None:
        raise bit_exact_error
    check_latency(summary)


@cocotb.test()
async def puppi_accuracy(dut):
    """PUPPI weights against the float64 evaluation of the same formula over generated events."""
    name = "puppi_accuracy"
    await accuracy_run(dut, name, rng_for(name), ACCURACY_EVENTS, LOWEST_THRESHOLDS)


def range_test(setting):
    median, rms = RANGE_SETTINGS[setting]
    name = f"puppi_range_{setting}"

    async def run(dut):
        settings = dict(LOWEST_THRESHOLDS, REGION_CENTER=region_center(RANGE_CENTER_ETA), **band_settings(median, rms))
        geometry = dict(generator.DEFAULT_GEOMETRY, center_eta=RANGE_CENTER_ETA)

        # cocotb mixes the test name into its seed, so take the run's own seed to give every setting one stream
        seed = int(os.environ.get("COCOTB_RANDOM_SEED", "0"))
        rng = np.random.default_rng([zlib.crc32(b"puppi_range"), seed])
        await accuracy_run(dut, name, rng, RANGE_EVENTS, settings, geometry, RANGE_NEUTRALS)

    run.__doc__ = f"Accuracy with median {median} and RMS {rms} in every band."
    return cocotb.test(name=name)(run)


@cocotb.test()
async def puppi_four_bands(dut):
    """A different median and RMS in each band, with neutrals in all four bands."""
    name = "puppi_four_bands"
    geometry = dict(generator.DEFAULT_GEOMETRY, center_eta=BANDS_CENTER_ETA, core_eta_half=BANDS_CORE_ETA_HALF)
    settings = dict(LOWEST_THRESHOLDS, REGION_CENTER=region_center(BANDS_CENTER_ETA),
                    REGION_CORE=region_core(BANDS_CORE_ETA_HALF, geometry["core_phi_half"]))
    for band, (median, rms) in enumerate(BAND_SETTINGS):
        settings.update({f"PUPPI_MEDIAN{band}": median, f"PUPPI_RMS{band}": rms})

    env, phase0 = await start_configured(dut, name, BANDS_EVENTS + 1, settings)
    source = generator.Generator("mixed", geometry=geometry)
    stimulus = physics_events(source, BANDS_EVENTS + 1, rng_for(name))
    env.plan(generator.stream(stimulus, phase0, generator.random_lags(source.rng, len(stimulus))), exact=True)
    summary, bit_exact_error = await finish_collecting(env, BANDS_EVENTS)

    events, weights = design_weights(env, env.log)
    neutrals = compare(events, weights)
    for band in range(4):
        inside = [neutral for neutral in neutrals if neutral.band == band]
        median, rms = BAND_SETTINGS[band]
        env.log.info("MEASURE %s band=%d median=%d rms=%d", name, band, median, rms)
        report(env.log, name, f"band={band} all", inside)
        report(env.log, name, f"band={band} partial", [neutral for neutral in inside if neutral.partial])
    check_accuracy(events, weights, env.log, name, needed=1)
    if bit_exact_error is not None:
        raise bit_exact_error
    check_latency(summary)

    configured = {(tuple(event.config["puppi_median"]), tuple(event.config["puppi_rms"])) for event in events}
    assert configured == {tuple(zip(*BAND_SETTINGS))}, f"the model's events ran with {configured}"
    partial = Counter(neutral.band for neutral in neutrals if neutral.partial)
    thin = {band: partial[band] for band in range(4) if partial[band] < BANDS_PARTIAL_NEEDED}
    assert not thin, f"partially weighted neutrals under {BANDS_PARTIAL_NEEDED} in a band: {thin}"


puppi_range_middle = range_test("middle")
puppi_range_low_median = range_test("low_median")
puppi_range_high_median = range_test("high_median")
puppi_range_small_rms = range_test("small_rms")
puppi_range_large_rms = range_test("large_rms")


@cocotb.test()
async def puppi_full_occupancy(dut):
    """Full occupancy, events back to back, neutrals weighted with the reset configuration."""
    name = "puppi_full_occupancy"
    # The same events as full_occupancy, so this run adds only the weight counts
    count = 200
    env = await start(dut, name, count + 1)
    source = generator.Generator("occupancy")
    events = [source.full_occupancy(bx) for bx in generator.bx_sequence(FIRST_BX, count + 1)]
    env.plan(generator.stream(events, first_phase0(env), generator.random_lags(source.rng, len(events))), exact=True)
    summary, bit_exact_error = await finish_collecting(env, count)

    pairs, _ = written_pairs(env)
    emitted = sum(1 for words, _ in pairs for word in words[1:47] if word and word_signature(word)[0] in NEUTRAL_IDS)
    neutrals = [neutral for _, event in pairs for neutral in event.neutrals]
    partial = sum(1 for neutral in neutrals if 0 < neutral["weight"] < WEIGHT_ONE)
    env.log.info("MEASURE puppi_full_occupancy neutrals_built=%d neutrals_emitted=%d partial_weights=%d",
                 len(neutrals), emitted, partial)
    if bit_exact_error is not None:
        raise bit_exact_error
    check_latency(summary)
    assert partial >= count, f"only {partial} neutrals with a weight between 0 and 256 in {count} events"


@cocotb.test()
async def puppi_commit_mid_run(dut):
    """Weight threshold, one band's median and RMS and the cone limits change by COMMIT under traffic."""
    name = "puppi_commit_mid_run"
    count = COMMIT_EVENTS

    # The region straddles bands 0 and 1
    geometry = dict(generator.DEFAULT_GEOMETRY, center_eta=350)
    env, phase0 = await start_configured(dut, name, count + 1, dict(LOWEST_THRESHOLDS, REGION_CENTER=350))
    source = generator.Generator("occupancy", geometry=geometry)
    events = [source.full_occupancy(bx) for bx in generator.bx_sequence(FIRST_BX, count + 1)]
    env.plan(generator.stream(events, phase0, generator.random_lags(source.rng, len(events))), exact=True)

    # Weight threshold in the middle of an event
    await env.wait_cycle(phase0 + COMMIT_SPACING * 48 + 21)
    await commit_settings(env, {"SUPPRESS": suppress(1, 128)})

    # Median and RMS of band 1 committed exactly in a phase-0 cycle
    await env.wait_cycle(phase0 + 2 * COMMIT_SPACING * 48 - 40)
    await env.write(ADDRESS["PUPPI_MEDIAN1"], 1500)
    await env.write(ADDRESS["PUPPI_RMS1"], 256)
    await env.access_at(phase0 + 2 * COMMIT_SPACING * 48, True, ADDRESS["COMMIT"], 1)

    # Cone limits, the reset RMS back in band 1, then a low median in band 0
    await env.wait_cycle(phase0 + 3 * COMMIT_SPACING * 48 + 5)
    await commit_settings(env, {"PUPPI_R2": puppi_r2(40, 1200), "PUPPI_RMS1": 512, "SUPPRESS": suppress(1, 0)})
    await env.wait_cycle(phase0 + 4 * COMMIT_SPACING * 48 + 33)
    await commit_settings(env, {"PUPPI_R2": puppi_r2(0, 9000), "PUPPI_MEDIAN0": 200})
    summary, bit_exact_error = await finish_collecting(env, count)

    # Every setting must have carried partially weighted neutrals in both bands
    settings = {}
    for event in env.results[-1].events:
        config = event.config
        key = (config["weight_threshold"], config["puppi_median"], config["puppi_rms"], config["rmin_sq"],
               config["r0_sq"])
        bands = settings.setdefault(key, Counter())
        for neutral in event.neutrals:
            if 0 < neutral["weight"] < WEIGHT_ONE:
                bands[neutral["band"]] += 1
    env.log.info("MEASURE puppi_commit_mid_run settings=%d partial_weights_per_band=%s", len(settings),
                 [dict(bands) for bands in settings.values()])
    if bit_exact_error is not None:
        raise bit_exact_error
    check_latency(summary)
    assert len(settings) == 5, f"{len(settings)} configurations seen, five expected"
    thin = [dict(bands) for bands in settings.values() if bands[0] == 0 or bands[1] == 0]
    assert not thin, f"a configuration without partially weighted neutrals in band 0 or 1: {thin}"


CASES = ["puppi_accuracy", "puppi_full_occupancy", "puppi_commit_mid_run", "puppi_four_bands"]
CASES += [f"puppi_range_{setting}" for setting in RANGE_SETTINGS]


@pytest.mark.parametrize("case", CASES)
def test_top_puppi(case):
    run_module(__name__, case, plusargs=[f"+{WEIGHT_LOG_PLUSARG}={WEIGHT_LOG}"])


def offline_trace(events, lags, phase0, settings):
    """The accuracy stream with its start-up commit, as the model takes it without a simulator."""
    apb, cycle = [], 4
    for name, value in list(settings.items()) + [("COMMIT", 1)]:
        apb.append((cycle, True, ADDRESS[name], value, 0xF))
        cycle += 3
    beats = generator.stream(events, phase0, lags)
    end = max(link[-1][0] for link in beats if link) + 2 * LATENCY_LIMIT
    return Trace(ready_cycle=2, beats=beats, end_cycle=end, apb=apb)


def test_model_accuracy():
    """The specified integer arithmetic, through the bit-exact model alone, against float64."""
    source = generator.Generator("mixed")
    rng = np.random.default_rng(zlib.crc32(b"model_accuracy"))
    events = physics_events(source, ACCURACY_EVENTS + 1, rng)
    lags = generator.random_lags(source.rng, len(events))
    result = Model().run(offline_trace(events, lags, COMMIT_LEAD, LOWEST_THRESHOLDS))
    log = logging.getLogger("model_accuracy")
    check_accuracy(result.events, model_weights(result.events), log, "model_accuracy", source="model")


def pileup_alphas(center_eta):
    """Float64 alpha, in 1/256 units and by band, of the pile-up neutrals that have a PV track in their cone."""
    geometry = dict(generator.DEFAULT_GEOMETRY, center_eta=center_eta)
    source = generator.Generator("pileup", geometry=geometry)
    events = [source.pileup(bx) for bx in generator.bx_sequence(FIRST_BX, PROFILE_EVENTS)]
    lags = generator.random_lags(source.rng, len(events))
    settings = dict(LOWEST_THRESHOLDS, REGION_CENTER=region_center(center_eta))
    result = Model().run(offline_trace(events, lags, COMMIT_LEAD, settings))

    alphas = {}
    for event in result.events:
        lanes = reference.event_lanes(event.objects["TRK"], event.vertex_z0, event.config)
        for neutral in event.neutrals:
            stored, _ = neutral_cluster(event, neutral["index"])
            placement = stored.placement
            expected = reference.neutral_reference(placement.local_eta, placement.local_phi,
                                                   placement.local_eta + center_eta, lanes, event.config)
            if expected.alpha is not None:
                alphas.setdefault(neutral["band"], []).append(expected.alpha * WEIGHT_ONE)
    return alphas


def test_pileup_alpha_profile():
    """The stated median and RMS ranges hold the alpha median and spread of pile-up neutrals in every band."""
    alphas = {}
    for center_eta in PROFILE_CENTERS:
        for band, values in pileup_alphas(center_eta).items():
            alphas.setdefault(band, []).extend(values)

    log = logging.getLogger("pileup_alpha_profile")
    outside = []
    for band in range(4):
        values = np.array(alphas.get(band, []))
        assert len(values) >= 150, f"only {len(values)} pile-up neutrals with a PV track in band {band}"
        median = float(np.median(values))
        below = values[values <= median]
        spread = float(values.std())
        spread_below = float(np.sqrt(np.mean((below - median) ** 2)))
        log.info("MEASURE pileup_alpha band=%d neutrals=%d median=%.0f std=%.0f rms_below_median=%.0f",
                 band, len(values), median, spread, spread_below)
        if not MEDIAN_RANGE[0] < median < MEDIAN_RANGE[1]:
            outside.append(f"band {band} median {median:.0f}")
        outside += [f"band {band} spread {value:.0f}" for value in (spread, spread_below)
                    if not RMS_RANGE[0] < value < RMS_RANGE[1]]
    assert not outside, f"pile-up alpha outside the stated register range: {outside}"
