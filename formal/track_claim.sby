[tasks]
prove

[options]
mode prove
depth 17

[engines]
smtbmc bitwuzla

[script]
read_slang -U SYNTHESIS -D FORMAL gpf_pkg.sv gpf_track_claim.sv gpf_track_claim_formal.sv --top gpf_track_claim_formal
prep -top gpf_track_claim_formal

[files]
../rtl/gpf_pkg.sv
../rtl/include/gpf_assert.svh
../rtl/gpf_track_claim.sv
gpf_track_claim_formal.sv
