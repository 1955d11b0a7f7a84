[tasks]
prove
reach

[options]
prove: mode prove
prove: depth 3
reach: mode cover
reach: depth 40

[engines]
smtbmc bitwuzla

[script]
prove: read_slang -U SYNTHESIS -D FORMAL gpf_pkg.sv gpf_ram_1r1w.sv gpf_spy_link.sv gpf_spy.sv gpf_spy_checks.sv gpf_spy_formal.sv --top gpf_spy_formal
reach: read_slang -U SYNTHESIS -D FORMAL gpf_pkg.sv gpf_ram_1r1w.sv gpf_spy_link.sv gpf_spy.sv gpf_spy_checks.sv gpf_spy_formal.sv --top gpf_spy_formal
prep -top gpf_spy_formal

[files]
../rtl/gpf_pkg.sv
../rtl/include/gpf_assert.svh
../rtl/gpf_ram_1r1w.sv
../rtl/gpf_spy_link.sv
../rtl/gpf_spy.sv
../dv/tests/checks/gpf_spy_checks.sv
gpf_spy_formal.sv
