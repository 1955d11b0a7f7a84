[tasks]
ready
stall
ready_puppi
stall_puppi

[options]
ready: mode prove
ready: depth 16
ready_puppi: mode prove
ready_puppi: depth 16
stall: mode prove
stall_puppi: mode prove

[engines]
ready: smtbmc bitwuzla
ready_puppi: smtbmc bitwuzla
stall: abc pdr
stall_puppi: abc pdr

[script]
ready: read_slang -U SYNTHESIS -D FORMAL gpf_pkg.sv gpf_crc_pkg.sv gpf_ram_1r1w.sv gpf_frame_buffer.sv gpf_framer.sv gpf_framer_formal.sv --top gpf_framer_formal
stall: read_slang -U SYNTHESIS -D FORMAL gpf_pkg.sv gpf_crc_pkg.sv gpf_ram_1r1w.sv gpf_frame_buffer.sv gpf_framer.sv gpf_framer_formal.sv --top gpf_framer_formal -G Backpressure=1
ready_puppi: read_slang -U SYNTHESIS -D FORMAL gpf_pkg.sv gpf_crc_pkg.sv gpf_ram_1r1w.sv gpf_frame_buffer.sv gpf_framer.sv gpf_framer_formal.sv --top gpf_framer_formal -G HeaderTag=8'hC3 -G TrailerTag=8'h3C
stall_puppi: read_slang -U SYNTHESIS -D FORMAL gpf_pkg.sv gpf_crc_pkg.sv gpf_ram_1r1w.sv gpf_frame_buffer.sv gpf_framer.sv gpf_framer_formal.sv --top gpf_framer_formal -G Backpressure=1 -G HeaderTag=8'hC3 -G TrailerTag=8'h3C
prep -top gpf_framer_formal

[files]
../rtl/gpf_pkg.sv
../rtl/gpf_crc_pkg.sv
../rtl/include/gpf_assert.svh
../rtl/gpf_ram_1r1w.sv
../rtl/gpf_frame_buffer.sv
../rtl/gpf_framer.sv
gpf_framer_formal.sv
