[tasks]
ready
ready_tight
stall
full
full_tight
stall_full
stall_full_tight

[options]
ready: mode prove
ready: depth 16
ready_tight: mode prove
ready_tight: depth 16
stall: mode prove
stall: depth 4
full: mode prove
full: depth 16
full_tight: mode prove
full_tight: depth 16
stall_full: mode prove
stall_full: depth 4
stall_full_tight: mode prove
stall_full_tight: depth 4

[engines]
ready: smtbmc bitwuzla
ready_tight: smtbmc bitwuzla
stall: smtbmc bitwuzla
full: smtbmc bitwuzla
full_tight: smtbmc bitwuzla
stall_full: smtbmc bitwuzla
stall_full_tight: smtbmc bitwuzla

[script]
ready: read_slang -U SYNTHESIS -D FORMAL gpf_pkg.sv gpf_crc_pkg.sv gpf_ram_1r1w.sv gpf_frame_buffer.sv gpf_tau_framer.sv gpf_tau_framer_formal.sv --top gpf_tau_framer_formal
ready_tight: read_slang -U SYNTHESIS -D FORMAL gpf_pkg.sv gpf_crc_pkg.sv gpf_ram_1r1w.sv gpf_frame_buffer.sv gpf_tau_framer.sv gpf_tau_framer_formal.sv --top gpf_tau_framer_formal -G Cadence=7
stall: read_slang -U SYNTHESIS -D FORMAL gpf_pkg.sv gpf_crc_pkg.sv gpf_ram_1r1w.sv gpf_frame_buffer.sv gpf_tau_framer.sv gpf_tau_framer_formal.sv --top gpf_tau_framer_formal -G Backpressure=1
full: read_slang -U SYNTHESIS -D FORMAL gpf_pkg.sv gpf_crc_pkg.sv gpf_ram_1r1w.sv gpf_frame_buffer.sv gpf_tau_framer.sv gpf_tau_framer_formal.sv --top gpf_tau_framer_formal -G NumPes=8 -G Cadence=48
full_tight: read_slang -U SYNTHESIS -D FORMAL gpf_pkg.sv gpf_crc_pkg.sv gpf_ram_1r1w.sv gpf_frame_buffer.sv gpf_tau_framer.sv gpf_tau_framer_formal.sv --top gpf_tau_framer_formal -G NumPes=8 -G Cadence=24
stall_full: read_slang -U SYNTHESIS -D FORMAL gpf_pkg.sv gpf_crc_pkg.sv gpf_ram_1r1w.sv gpf_frame_buffer.sv gpf_tau_framer.sv gpf_tau_framer_formal.sv --top gpf_tau_framer_formal -G NumPes=8 -G Cadence=48 -G Backpressure=1
stall_full_tight: read_slang -U SYNTHESIS -D FORMAL gpf_pkg.sv gpf_crc_pkg.sv gpf_ram_1r1w.sv gpf_frame_buffer.sv gpf_tau_framer.sv gpf_tau_framer_formal.sv --top gpf_tau_framer_formal -G NumPes=8 -G Cadence=24 -G Backpressure=1
prep -top gpf_tau_framer_formal

[files]
../rtl/gpf_pkg.sv
../rtl/gpf_crc_pkg.sv
../rtl/include/gpf_assert.svh
../rtl/gpf_ram_1r1w.sv
../rtl/gpf_frame_buffer.sv
../rtl/gpf_tau_framer.sv
gpf_tau_framer_formal.sv
