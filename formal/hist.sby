[tasks]
prove
eight
reach
tight
reach_tight

[options]
prove: mode prove
prove: depth 2
eight: mode prove
eight: depth 2
reach: mode cover
reach: depth 40
tight: mode prove
tight: depth 2
reach_tight: mode cover
reach_tight: depth 12

[engines]
smtbmc bitwuzla

[script]
prove: read_slang -U SYNTHESIS -D FORMAL gpf_pkg.sv gpf_ram_1r1w.sv gpf_hist.sv gpf_hist_checks.sv gpf_hist_formal.sv --top gpf_hist_formal
eight: read_slang -U SYNTHESIS -D FORMAL gpf_pkg.sv gpf_ram_1r1w.sv gpf_hist.sv gpf_hist_checks.sv gpf_hist_formal.sv --top gpf_hist_formal -G NumHistograms=8
reach: read_slang -U SYNTHESIS -D FORMAL gpf_pkg.sv gpf_ram_1r1w.sv gpf_hist.sv gpf_hist_checks.sv gpf_hist_formal.sv --top gpf_hist_formal
tight: read_slang -U SYNTHESIS -D FORMAL gpf_pkg.sv gpf_ram_1r1w.sv gpf_hist.sv gpf_hist_checks.sv gpf_hist_formal.sv --top gpf_hist_formal -G RecordGap=3
reach_tight: read_slang -U SYNTHESIS -D FORMAL gpf_pkg.sv gpf_ram_1r1w.sv gpf_hist.sv gpf_hist_checks.sv gpf_hist_formal.sv --top gpf_hist_formal -G RecordGap=3
prep -top gpf_hist_formal

[files]
../rtl/gpf_pkg.sv
../rtl/include/gpf_assert.svh
../rtl/gpf_ram_1r1w.sv
../rtl/gpf_hist.sv
../dv/tests/checks/gpf_hist_checks.sv
gpf_hist_formal.sv
