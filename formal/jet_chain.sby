[tasks]
prove
prove_rate
cone
reach

[options]
prove: mode prove
prove_rate: mode prove
cone: mode prove
reach: mode cover
prove: depth 3
prove_rate: depth 4
cone: depth 4
reach: depth 24

[engines]
smtbmc bitwuzla

[script]
prove: read_slang -U SYNTHESIS -D FORMAL gpf_pkg.sv gpf_cone_test.sv gpf_jet_pe.sv gpf_jet_chain.sv gpf_tap_formal.sv gpf_jet_chain_formal.sv --top gpf_jet_chain_formal
reach: read_slang -U SYNTHESIS -D FORMAL gpf_pkg.sv gpf_cone_test.sv gpf_jet_pe.sv gpf_jet_chain.sv gpf_tap_formal.sv gpf_jet_chain_formal.sv --top gpf_jet_chain_formal
prove_rate: read_slang -U SYNTHESIS -D FORMAL -G NumPes=2 -G Slots=4 gpf_pkg.sv gpf_cone_test.sv gpf_jet_pe.sv gpf_jet_chain.sv gpf_tap_formal.sv gpf_jet_chain_formal.sv --top gpf_jet_chain_formal
cone: read_slang -U SYNTHESIS -D FORMAL -G NumPes=1 -G Slots=3 -G ConeCheck=1 gpf_pkg.sv gpf_cone_test.sv gpf_jet_pe.sv gpf_jet_chain.sv gpf_tap_formal.sv gpf_jet_chain_formal.sv --top gpf_jet_chain_formal
prep -top gpf_jet_chain_formal
prove: cutpoint gpf_jet_chain_formal/w:*square_eta_sq_q gpf_jet_chain_formal/w:*square_phi_sq_q

[files]
../rtl/gpf_pkg.sv
../rtl/include/gpf_assert.svh
../rtl/gpf_cone_test.sv
../rtl/gpf_jet_pe.sv
../rtl/gpf_jet_chain.sv
gpf_tap_formal.sv
gpf_jet_chain_formal.sv
