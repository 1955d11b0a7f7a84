// Testbench top that connects the seed chain and the tau chain as the instance does.
module tb_tau_chain
  import gpf_pkg::*;
#(
    parameter int unsigned NumPes = NumTaus,
    parameter int unsigned Slots = NumSlots,
    parameter int unsigned ReplayDelay = TauReplayDelay
) (
    input  logic                       clk_i,
    input  logic                       rst_ni,
    input  frame_tap_t                 tap_i,
    input  tap_evt_t                   tap_evt_i,
    input  tau_cfg_t                   tau_cfg_i,
    input  logic                       commit_now_i,
    output logic       [   NumPes-1:0] seed_write_o,
    output tau_seed_t  [   NumPes-1:0] seed_o,
    output tau_slot_t                  slot_o,
    output tau_cfg_t                   seeds_cfg_o,
    output tau_evt_t                   seeds_evt_o,
    output tau_t                       tau_o,
    output logic       [TauIndexW-1:0] tau_index_o,
    output logic                       tau_close_o,
    output tau_cfg_t                   cfg_o,
    output tau_evt_t                   evt_o,
    output logic                       evt_valid_o
);

  gpf_tau_seeds #(
      .NumPes     (NumPes),
      .Slots      (Slots),
      .ReplayDelay(ReplayDelay)
  ) u_seeds (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .tap_i       (tap_i),
      .tap_evt_i   (tap_evt_i),
      .tau_cfg_i   (tau_cfg_i),
      .commit_now_i(commit_now_i),
      .seed_write_o(seed_write_o),
      .seed_o      (seed_o),
      .slot_o      (slot_o),
      .cfg_o       (seeds_cfg_o),
      .evt_o       (seeds_evt_o)
  );

  gpf_tau_chain #(
      .NumPes(NumPes),
      .Slots (Slots)
  ) u_chain (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .seed_write_i(seed_write_o),
      .seed_i      (seed_o),
      .slot_i      (slot_o),
      .cfg_i       (seeds_cfg_o),
      .evt_i       (seeds_evt_o),
      .tau_o       (tau_o),
      .tau_index_o (tau_index_o),
      .tau_close_o (tau_close_o),
      .cfg_o       (cfg_o),
      .evt_o       (evt_o),
      .evt_valid_o (evt_valid_o)
  );

endmodule
