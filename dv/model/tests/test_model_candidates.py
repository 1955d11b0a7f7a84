from gpf_model.formats import ID_HPLUS, ID_NEUTRAL, ID_PHOTON, unpack_candidate
from harness import cluster, pids, run_event, track


def neutral(event, index):
    return next(record for record in event.neutrals if record["index"] == index)


def test_remainder_at_resolution_cut():
    # Both clusters have pt 200, so the cut is res_k * had_res[200 >> 6] = 32 * 40 = 1280 and a neutral needs
    # remainder * 16 > 1280. Track 120 leaves 80 (1280, not above), track 119 leaves 81 (1296).
    event = run_event(tracks=[track(120, 0, 0), track(119, 100, 0)],
                      hadronic=[cluster(200, 0, 0), cluster(200, 100, 0)])
    assert event.remainders["HAD"] == [80, 81]
    assert pids(event) == {0: ID_HPLUS, 1: ID_HPLUS, 33: ID_NEUTRAL}


def test_photon_at_resolution_cut():
    # EM pt 64 with no track: the cut is 32 * em_res[1] = 32 * 12 = 384, so remainder 24 (384) is not built and
    # 25 (400) is. The EM remainders come from track 40 taking min(40, 64) and track 39 taking 39.
    event = run_event(tracks=[track(40, 0, 0), track(39, 100, 0)], em=[cluster(64, 0, 3), cluster(64, 100, 3)])
    assert event.remainders["EM"] == [24, 25]
    assert pids(event) == {0: ID_HPLUS, 1: ID_HPLUS, 57: ID_PHOTON}


def test_input_indices_and_built_count():
    # Slots count halo objects too: hadronic slot 0 is in the halo (local eta 200), so the core cluster is slot 1
    # with index 33. EM slot 1 gives index 57. Two charged, one neutral hadron and one photon are built.
    event = run_event(tracks=[track(100, -100, 40), track(100, 100, -40, charge=0)],
                      hadronic=[cluster(400, 200, 0), cluster(400, 0, 0)],
                      em=[cluster(200, 190, 60), cluster(200, -50, -50)])
    assert sorted(pids(event)) == [0, 1, 33, 57]
    assert event.built == 4
    assert [record["index"] for record in event.neutrals] == [33, 57]


def test_halo_track_subtracts_from_core_cluster():
    # The halo track at local eta 175 links to the core cluster at 170 (dR2 25) and takes 100 of its 300
    event = run_event(tracks=[track(100, 175, 0)], hadronic=[cluster(300, 170, 0)])
    assert event.track_sums == [100] and event.remainders["HAD"] == [200]
    assert pids(event) == {32: ID_NEUTRAL}


def test_track_sum_saturates():
    # 40000 + 40000 saturates at 65535, so a cluster of 65535 keeps nothing and one of 65535 with one track
    # of 40000 keeps 25535
    event = run_event(tracks=[track(40000, 0, 0), track(40000, 1, 0), track(40000, 100, 0)],
                      hadronic=[cluster(65535, 0, 1), cluster(65535, 100, 1)])
    assert event.track_sums == [65535, 40000]
    assert event.remainders["HAD"] == [0, 25535]


def test_neutral_pt_beyond_field_range():
    # An isolated 65535 cluster with one PV track at dR2 2500, outside the hadronic limit but in the cone.
    # With rms 0 any alpha above the median gives weight 256, so the weighted pt stays 65535 and the output pt
    # saturates at 16383. The weight field holds min(255, 256).
    event = run_event(tracks=[track(400, 50, 0)], hadronic=[cluster(65535, 0, 0)], puppi_rms=(0, 512, 512, 512))
    record = neutral(event, 32)
    assert record["alpha"] > 1024
    assert (record["pt"], record["weight"], record["weighted_pt"]) == (65535, 256, 65535)
    words = [unpack_candidate(word) for word in event.words[1:1 + event.emitted]]
    hadron = next(word for word in words if word.pid == ID_NEUTRAL)
    assert (hadron.pt, hadron.weight) == (16383, 255)


def test_charged_weight_follows_pv():
    # Charged candidates carry weight 256 from the PV and 0 otherwise, and their pt is never weighted
    event = run_event(tracks=[track(100, 0, 0, z0=3), track(100, 50, 0, z0=30)], vertex_z0=0, chs_enable=0)
    assert [(c.pv, c.weight, c.pt) for c in event.candidates] == [(True, 256, 100), (False, 0, 100)]
    assert event.suppressed == 0
