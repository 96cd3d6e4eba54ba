// 40GBASE-R deskew and lane reorder (placeholder until the FIFOs are built)
module af_deskew
  import af_pkg::*;
#(
    parameter type lane_blk_t = af_pkg::af_lane_blk_t,
    parameter type am_state_t = af_pkg::af_am_state_t,
    parameter type events_t = af_pkg::af_events_t,
    parameter int unsigned DEPTH = DESKEW_DEPTH
) (
    input  logic                  clk,
    input  logic                  rst_n,
    input  logic                  active,
    input  logic      [LANES-1:0] block_locked,
    input  lane_blk_t             lane_blk    [LANES],
    input  am_state_t             am_state    [LANES],
    output lane_blk_t             out_blk     [SLOTS],
    output logic                  aligned,
    output events_t               events
);

  logic unused_inputs;

  assign unused_inputs = ^{clk, rst_n, active, block_locked, lane_blk[0], am_state[0], DEPTH};
  assign out_blk[0] = '0;
  assign out_blk[1] = '0;
  assign aligned = 1'b0;
  assign events = '0;

endmodule
