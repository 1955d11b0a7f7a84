[tasks]
bmc
cone
reach

[options]
bmc: mode bmc
bmc: depth 30
cone: mode prove
cone: depth 4
reach: mode cover
reach: depth 24

[engines]
smtbmc bitwuzla

[script]
bmc: read_slang -U SYNTHESIS -D FORMAL gpf_pkg.sv gpf_ram_1r1w.sv gpf_cone_test.sv gpf_tau_seed_pe.sv gpf_tau_seeds.sv gpf_tau_pe.sv gpf_tau_chain.sv gpf_tap_formal.sv gpf_tau_formal.sv --top gpf_tau_formal
reach: read_slang -U SYNTHESIS -D FORMAL gpf_pkg.sv gpf_ram_1r1w.sv gpf_cone_test.sv gpf_tau_seed_pe.sv gpf_tau_seeds.sv gpf_tau_pe.sv gpf_tau_chain.sv gpf_tap_formal.sv gpf_tau_formal.sv --top gpf_tau_formal
cone: read_slang -U SYNTHESIS -D FORMAL gpf_pkg.sv gpf_ram_1r1w.sv gpf_cone_test.sv gpf_tau_seed_pe.sv gpf_tau_seeds.sv gpf_tau_pe.sv gpf_tau_chain.sv gpf_tap_formal.sv gpf_tau_formal.sv --top gpf_cone_test_formal
bmc: prep -top gpf_tau_formal
reach: prep -top gpf_tau_formal
cone: prep -top gpf_cone_test_formal
bmc: cutpoint gpf_tau_formal/w:*square_eta_sq_q gpf_tau_formal/w:*square_phi_sq_q
reach: cutpoint gpf_tau_formal/w:*square_eta_sq_q gpf_tau_formal/w:*square_phi_sq_q

[files]
../rtl/gpf_pkg.sv
../rtl/include/gpf_assert.svh
../rtl/gpf_ram_1r1w.sv
../rtl/gpf_cone_test.sv
../rtl/gpf_tau_seed_pe.sv
../rtl/gpf_tau_seeds.sv
../rtl/gpf_tau_pe.sv
../rtl/gpf_tau_chain.sv
gpf_tap_formal.sv
gpf_tau_formal.sv
