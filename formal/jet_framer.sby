[tasks]
ready
stall
ready_tight
full
stall_full
stall_full_tight

[options]
ready: mode prove
ready: depth 16
stall: mode prove
ready_tight: mode prove
ready_tight: depth 16
full: mode prove
full: depth 16
stall_full: mode prove
stall_full: depth 4
stall_full_tight: mode prove
stall_full_tight: depth 4

[engines]
ready: smtbmc bitwuzla
stall: abc pdr
ready_tight: smtbmc bitwuzla
full: smtbmc bitwuzla
stall_full: smtbmc bitwuzla
stall_full_tight: smtbmc bitwuzla

[script]
ready: read_slang -U SYNTHESIS -D FORMAL gpf_pkg.sv gpf_crc_pkg.sv gpf_ram_1r1w.sv gpf_frame_buffer.sv gpf_jet_framer.sv gpf_jet_framer_formal.sv --top gpf_jet_framer_formal
stall: read_slang -U SYNTHESIS -D FORMAL gpf_pkg.sv gpf_crc_pkg.sv gpf_ram_1r1w.sv gpf_frame_buffer.sv gpf_jet_framer.sv gpf_jet_framer_formal.sv --top gpf_jet_framer_formal -G Backpressure=1
ready_tight: read_slang -U SYNTHESIS -D FORMAL gpf_pkg.sv gpf_crc_pkg.sv gpf_ram_1r1w.sv gpf_frame_buffer.sv gpf_jet_framer.sv gpf_jet_framer_formal.sv --top gpf_jet_framer_formal -G Cadence=6
full: read_slang -U SYNTHESIS -D FORMAL gpf_pkg.sv gpf_crc_pkg.sv gpf_ram_1r1w.sv gpf_frame_buffer.sv gpf_jet_framer.sv gpf_jet_framer_formal.sv --top gpf_jet_framer_formal -G FrameWords=20 -G Cadence=48
stall_full: read_slang -U SYNTHESIS -D FORMAL gpf_pkg.sv gpf_crc_pkg.sv gpf_ram_1r1w.sv gpf_frame_buffer.sv gpf_jet_framer.sv gpf_jet_framer_formal.sv --top gpf_jet_framer_formal -G FrameWords=20 -G Cadence=48 -G Backpressure=1
stall_full_tight: read_slang -U SYNTHESIS -D FORMAL gpf_pkg.sv gpf_crc_pkg.sv gpf_ram_1r1w.sv gpf_frame_buffer.sv gpf_jet_framer.sv gpf_jet_framer_formal.sv --top gpf_jet_framer_formal -G FrameWords=20 -G Cadence=20 -G Backpressure=1
prep -top gpf_jet_framer_formal

[files]
../rtl/gpf_pkg.sv
../rtl/gpf_crc_pkg.sv
../rtl/include/gpf_assert.svh
../rtl/gpf_ram_1r1w.sv
../rtl/gpf_frame_buffer.sv
../rtl/gpf_jet_framer.sv
gpf_jet_framer_formal.sv
