// Event counters and order latency capture
module af_counters
  import af_pkg::*;
#(
    parameter int unsigned NUM = unsigned'(CNT_LOOKUPS) + 1,
    parameter type events_t = af_pkg::af_event_counts_t
) (
    input  logic                             clk,
    input  logic                             rst_n,
    input  logic                             clear,
    input  events_t                          events,
    input  logic                             lat_valid,
    input  logic    [STAMP_W-1:0]            lat_cycles,
    output logic    [    NUM-1:0][CNT_W-1:0] count,
    output logic    [  CNT_W-1:0]            lat_last,
    output logic    [  CNT_W-1:0]            lat_min,
    output logic    [  CNT_W-1:0]            lat_max,
    output logic    [  CNT_W-1:0]            lat_count
);

  localparam logic [CNT_W-1:0] LAT_MIN_RESET = '1;

  logic [CNT_W-1:0] latency;
  logic unused_events;

  assign latency = CNT_W'(lat_cycles);
  assign unused_events = ^events[$size(events, 1)-1:NUM];

  // event counters
  for (genvar index = 0; index < NUM; index++) begin : g_counter
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        count[index] <= '0;
      end else if (clear) begin
        count[index] <= '0;
      end else begin
        count[index] <= count[index] + CNT_W'(events[index]);
      end
    end
  end

  // latency capture
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      lat_last  <= '0;
      lat_min   <= LAT_MIN_RESET;
      lat_max   <= '0;
      lat_count <= '0;
    end else if (clear) begin
      lat_last  <= '0;
      lat_min   <= LAT_MIN_RESET;
      lat_max   <= '0;
      lat_count <= '0;
    end else if (lat_valid) begin
      lat_last  <= latency;
      lat_count <= lat_count + 1'b1;
      if (latency < lat_min) begin
        lat_min <= latency;
      end
      if (latency > lat_max) begin
        lat_max <= latency;
      end
    end
  end

  if (int'(NUM) > $size(events, 1)) begin : g_bad_num
    $error("af_counters: more counters than event bits");
  end

  // checks
  a_clear_wins :
  assert property (@(posedge clk) disable iff (!rst_n)
      clear |=> (count == '0) && (lat_count == '0) && (lat_min == LAT_MIN_RESET))
  else $error("af_counters: clear did not take effect");

  a_min_max_order :
  assert property (@(posedge clk) disable iff (!rst_n) (lat_count != '0) |-> (lat_min <= lat_max))
  else $error("af_counters: latency minimum above maximum");

endmodule
