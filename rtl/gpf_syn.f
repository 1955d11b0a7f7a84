+incdir+rtl/include
+define+GPF_MACRO_RAM
rtl/gpf_pkg.sv
rtl/gpf_puppi_tables_pkg.sv
rtl/gpf_jet_trig_pkg.sv
rtl/gpf_crc_pkg.sv
rtl/gpf_ram_1r1w.sv
rtl/gpf_counter.sv
rtl/gpf_reset_sync.sv
rtl/gpf_cadence.sv
rtl/gpf_link_rx.sv
rtl/gpf_regionizer_locate.sv
rtl/gpf_store_slots.sv
rtl/gpf_regionizer_send.sv
rtl/gpf_regionizer.sv
rtl/gpf_region_store.sv
rtl/gpf_halo_rx.sv
rtl/gpf_regs_counters.sv
rtl/gpf_regs_spy.sv
rtl/gpf_regs.sv
rtl/gpf_had_linker_pe.sv
rtl/gpf_had_linker.sv
rtl/gpf_track_claim.sv
rtl/gpf_em_linker.sv
rtl/gpf_mu_linker.sv
rtl/gpf_pf_sums.sv
rtl/gpf_pf_neutral.sv
rtl/gpf_pf_arbiter.sv
rtl/gpf_puppi_vertex.sv
rtl/gpf_puppi_cone.sv
rtl/gpf_puppi_recip.sv
rtl/gpf_puppi_weight.sv
rtl/gpf_packer.sv
rtl/gpf_sorter.sv
rtl/gpf_cand_store.sv
rtl/gpf_frame_buffer.sv
rtl/gpf_framer.sv
rtl/gpf_cone_test.sv
rtl/gpf_jet_pe.sv
rtl/gpf_jet_chain.sv
rtl/gpf_jet_cordic.sv
rtl/gpf_jet_sums.sv
rtl/gpf_jet_framer.sv
rtl/gpf_tau_framer.sv
rtl/gpf_tau_seed_pe.sv
rtl/gpf_tau_seeds.sv
rtl/gpf_tau_pe.sv
rtl/gpf_tau_chain.sv
rtl/gpf_hist.sv
rtl/gpf_spy_link.sv
rtl/gpf_spy.sv
rtl/gpf_top.sv
