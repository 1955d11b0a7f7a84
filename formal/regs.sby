[tasks]
commit
reach

[options]
commit: mode prove
commit: depth 3
reach: mode cover
reach: depth 16

[engines]
smtbmc bitwuzla

[script]
read_slang -U SYNTHESIS -D FORMAL gpf_pkg.sv gpf_counter.sv gpf_regs_counters.sv gpf_regs_spy.sv gpf_regs.sv gpf_regs_formal.sv --top gpf_regs_formal
prep -top gpf_regs_formal

[files]
../rtl/gpf_pkg.sv
../rtl/include/gpf_assert.svh
../rtl/gpf_counter.sv
../rtl/gpf_regs_counters.sv
../rtl/gpf_regs_spy.sv
../rtl/gpf_regs.sv
gpf_regs_formal.sv
