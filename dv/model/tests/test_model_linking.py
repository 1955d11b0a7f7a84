from gpf_model.formats import ID_EMINUS, ID_HMINUS, ID_HPLUS, ID_MUMINUS, ID_NEUTRAL, ID_PHOTON
from harness import cluster, muon, pids, run_event, track


def test_hadronic_tie_takes_lower_cluster_slot():
    # Clusters 1 and 2 are both at dR2 100 from the track and cluster 0 is at 400, so the tie goes to slot 1
    event = run_event(tracks=[track(40, 0, 0)],
                      hadronic=[cluster(100, 20, 0), cluster(100, 10, 0), cluster(100, 0, 10)])
    assert event.links[0].had == 1
    assert event.track_sums == [0, 40, 0]


def test_hadronic_shared_cluster():
    # Both tracks are nearest to cluster 0, which takes the sum of both, 30 + 50
    event = run_event(tracks=[track(30, 0, 0), track(50, 4, 0)], hadronic=[cluster(200, 2, 0), cluster(200, 40, 0)])
    assert [link.had for link in event.links] == [0, 0]
    assert event.track_sums == [80, 0]


def test_limits_are_exclusive():
    # With limits 100, 25 and 9, a pair at dR2 100, 25 or 9 stays unlinked, and 98 (7, 7), 16 and 8 (2, 2) link
    limits = dict(had_dr2_max=100, em_dr2_max=25, mu_dr2_max=9)
    at_limit = run_event(tracks=[track(40, 0, 0), track(40, 200, 0), track(40, -200, 0)],
                         hadronic=[cluster(100, 10, 0)], em=[cluster(50, 200, 5)], muons=[muon(50, -197, 0)],
                         **limits)
    assert [link.had for link in at_limit.links] == [None, None, None]
    assert at_limit.em_links == [None] and at_limit.mu_links == [None]
    inside = run_event(tracks=[track(40, 0, 0), track(40, 200, 0), track(40, -200, 0)],
                       hadronic=[cluster(100, 7, 7)], em=[cluster(50, 200, 4)], muons=[muon(50, -198, 2)],
                       **limits)
    assert [link.had for link in inside.links] == [0, None, None]
    assert inside.em_links == [1] and inside.mu_links == [2]


def test_claim_at_equal_dr2_goes_to_lower_cluster():
    # EM 0 and EM 1 both sit at dR2 9 from track 0. EM 1 is also at dR2 9 from track 1 and takes track 0 on the
    # tie of track slots. EM 0 keeps track 0 on the tie of cluster slots, and EM 1 does not fall back to track 1.
    event = run_event(tracks=[track(40, 0, 0), track(40, -6, 0)], em=[cluster(20, 3, 0), cluster(20, -3, 0)])
    assert event.em_links == [0, None]
    assert [link.em for link in event.links] == [0, None]


def test_claim_by_smaller_dr2():
    # EM 0 is at dR2 16 and EM 1 at dR2 4 from the only track, so EM 1 keeps it
    event = run_event(tracks=[track(40, 0, 0)], em=[cluster(20, 4, 0), cluster(20, 0, 2)])
    assert event.em_links == [None, 0]
    assert event.links[0].em == 1


def test_muon_claims_resolved_among_muons():
    # Muon 1 is closer (dR2 1 against 4) and keeps the track, muon 0 stays unlinked
    event = run_event(tracks=[track(100, 0, 0, charge=0)], muons=[muon(100, 2, 0), muon(100, 1, 0)])
    assert event.mu_links == [None, 0]
    assert pids(event) == {0: ID_MUMINUS}


def test_electron_tag():
    # |150 - 160| * 16 = 160 <= 160 * 8 and quality 12 >= 8, so the cluster is an electron and the track gives e-.
    # The electron track adds nothing to its hadronic cluster, whose full pt 300 stays.
    event = run_event(tracks=[track(160, 0, 0, charge=0)], em=[cluster(150, 0, 1, quality=12)],
                      hadronic=[cluster(300, 1, 0)])
    assert event.electrons == [True] and event.links[0].electron
    assert event.track_sums == [0] and event.remainders["HAD"] == [300]
    assert pids(event) == {0: ID_EMINUS, 32: ID_NEUTRAL}


def test_electron_tag_limits():
    # E/p at the tolerance: |240 - 160| * 16 = 1280 = 160 * 8 tags, and 241 gives 1296 and does not.
    # Quality 7 is below ele_quality_min 8. A halo cluster (local eta 180) is never an electron.
    tagged = run_event(tracks=[track(160, 0, 0)], em=[cluster(240, 0, 1, quality=8)])
    assert tagged.electrons == [True]
    for em in (cluster(241, 0, 1, quality=8), cluster(160, 0, 1, quality=7)):
        assert run_event(tracks=[track(160, 0, 0)], em=[em]).electrons == [False]
    halo = run_event(tracks=[track(160, 178, 0)], em=[cluster(160, 180, 0, quality=15)])
    assert halo.em_links == [0] and halo.electrons == [False]


def test_muon_and_electron_on_one_track():
    # Both claim the track, so it is a muon track and gives mu-. The EM cluster is no electron, keeps its full
    # 160 and 160 * 16 = 2560 > res_k * em_res[160 >> 6] = 32 * 16, so it gives a photon with index 56.
    event = run_event(tracks=[track(160, 0, 0, charge=0)], em=[cluster(160, 0, 1, quality=12)],
                      muons=[muon(160, 1, 0, charge=0)])
    assert event.links[0].muon and not event.links[0].electron
    assert event.em_links == [0] and event.mu_links == [0] and event.electrons == [False]
    assert event.remainders["EM"] == [160]
    assert pids(event) == {0: ID_MUMINUS, 56: ID_PHOTON}


def test_charged_pion():
    # 20 GeV track (160), 2 GeV EM (16) and 18 GeV hadronic (144), all linked. The EM cluster fails E/p
    # (|16 - 160| * 16 = 2304 > 1280), so the track keeps 160 - min(160, 16) = 144 for the hadronic sum and the
    # EM cluster keeps 16 - 16 = 0. The hadronic remainder is 0 because 144 does not exceed 144.
    event = run_event(tracks=[track(160, 0, 0)], em=[cluster(16, 0, 2, quality=12)], hadronic=[cluster(144, 3, 0)])
    assert event.links[0].had == 0 and event.links[0].em == 0
    assert event.track_sums == [144]
    assert event.remainders == {"HAD": [0], "EM": [0]}
    assert pids(event) == {0: ID_HPLUS}
    assert event.built == 1 and event.neutrals == []


def test_empty_slots_never_match():
    # Clusters and muons without tracks stay unlinked, and tracks without clusters have no links
    lonely = run_event(hadronic=[cluster(100, 0, 0)], em=[cluster(100, 0, 0)], muons=[muon(100, 0, 0)])
    assert lonely.links == [] and lonely.em_links == [None] and lonely.mu_links == [None]
    bare = run_event(tracks=[track(100, 0, 0, charge=0)])
    assert bare.links[0].had is None and bare.links[0].em is None and bare.links[0].mu is None
    assert pids(bare) == {0: ID_HMINUS}
