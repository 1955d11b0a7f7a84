[tasks]
track
had
em
muon
reach_track
reach_muon

[options]
track: mode prove
had: mode prove
em: mode prove
muon: mode prove
reach_track: mode cover
reach_muon: mode cover
depth 4
reach_track: depth 68
reach_muon: depth 68

[engines]
smtbmc bitwuzla

[script]
track: read_slang -U SYNTHESIS -D FORMAL gpf_pkg.sv gpf_link_rx.sv gpf_link_rx_formal.sv --top gpf_link_rx_formal
reach_track: read_slang -U SYNTHESIS -D FORMAL gpf_pkg.sv gpf_link_rx.sv gpf_link_rx_formal.sv --top gpf_link_rx_formal
had: read_slang -U SYNTHESIS -D FORMAL gpf_pkg.sv gpf_link_rx.sv gpf_link_rx_formal.sv --top gpf_link_rx_formal -G Capacity=24
em: read_slang -U SYNTHESIS -D FORMAL gpf_pkg.sv gpf_link_rx.sv gpf_link_rx_formal.sv --top gpf_link_rx_formal -G Capacity=16
muon: read_slang -U SYNTHESIS -D FORMAL gpf_pkg.sv gpf_link_rx.sv gpf_link_rx_formal.sv --top gpf_link_rx_formal -G Capacity=4 -G HasVertex=1
reach_muon: read_slang -U SYNTHESIS -D FORMAL gpf_pkg.sv gpf_link_rx.sv gpf_link_rx_formal.sv --top gpf_link_rx_formal -G Capacity=4 -G HasVertex=1
prep -top gpf_link_rx_formal

[files]
../rtl/gpf_pkg.sv
../rtl/include/gpf_assert.svh
../rtl/gpf_link_rx.sv
gpf_link_rx_formal.sv
