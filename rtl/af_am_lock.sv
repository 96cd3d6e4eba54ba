// 40GBASE-R alignment-marker lock for one lane (placeholder until the marker logic is built)
module af_am_lock
  import af_pkg::*;
#(
    parameter type lane_blk_t = af_pkg::af_lane_blk_t,
    parameter type am_cfg_t   = af_pkg::af_am_cfg_t,
    parameter type am_state_t = af_pkg::af_am_state_t,
    parameter type events_t   = af_pkg::af_events_t
) (
    input  logic      clk,
    input  logic      rst_n,
    input  logic      used,
    input  logic      block_locked,
    input  am_cfg_t   am,
    input  lane_blk_t lane_blk,
    output am_state_t state,
    output events_t   events
);

  logic unused_inputs;

  assign unused_inputs = ^{clk, rst_n, used, block_locked, am, lane_blk};
  assign state = '0;
  assign events = '0;

endmodule
