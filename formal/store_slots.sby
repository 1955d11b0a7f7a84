[tasks]
prove
reach

[options]
prove: mode prove
prove: depth 2
reach: mode cover
reach: depth 8

[engines]
smtbmc bitwuzla

[script]
read_slang -U SYNTHESIS -D FORMAL gpf_pkg.sv gpf_store_slots.sv gpf_store_slots_formal.sv --top gpf_store_slots_formal
prep -top gpf_store_slots_formal

[files]
../rtl/gpf_pkg.sv
../rtl/include/gpf_assert.svh
../rtl/gpf_store_slots.sv
gpf_store_slots_formal.sv
