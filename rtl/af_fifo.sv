// Show-ahead FIFO in flops
module af_fifo #(
    parameter  int unsigned WIDTH   = 8,
    parameter  int unsigned DEPTH   = 4,
    localparam int unsigned PTR_W   = unsigned'((DEPTH > 1) ? $clog2(DEPTH) : 1),
    localparam int unsigned COUNT_W = unsigned'($clog2(DEPTH + 1))
) (
    input  logic               clk,
    input  logic               rst_n,
    input  logic               push,
    input  logic [  WIDTH-1:0] wdata,
    input  logic               pop,
    output logic [  WIDTH-1:0] rdata,
    output logic               full,
    output logic               empty,
    output logic [COUNT_W-1:0] count
);

  localparam logic [PTR_W-1:0] LAST_PTR = PTR_W'(DEPTH - 1);
  localparam logic [COUNT_W-1:0] FULL_COUNT = COUNT_W'(DEPTH);

  logic [WIDTH-1:0] mem[DEPTH];
  logic [PTR_W-1:0] wr_ptr;
  logic [PTR_W-1:0] rd_ptr;
  logic do_push;
  logic do_pop;

  assign do_push = push && !full;
  assign do_pop = pop && !empty;
  assign full = (count == FULL_COUNT);
  assign empty = (count == '0);
  assign rdata = mem[rd_ptr];

  // storage
  always_ff @(posedge clk) begin
    if (do_push) begin
      mem[wr_ptr] <= wdata;
    end
  end

  // pointers and count
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wr_ptr <= '0;
      rd_ptr <= '0;
      count  <= '0;
    end else begin
      if (do_push) begin
        wr_ptr <= (wr_ptr == LAST_PTR) ? '0 : wr_ptr + 1'b1;
      end
      if (do_pop) begin
        rd_ptr <= (rd_ptr == LAST_PTR) ? '0 : rd_ptr + 1'b1;
      end
      if (do_push && !do_pop) begin
        count <= count + 1'b1;
      end else if (do_pop && !do_push) begin
        count <= count - 1'b1;
      end
    end
  end

  if (DEPTH < 1) begin : g_bad_depth
    $error("af_fifo: DEPTH must be at least 1");
  end

  // checks
  a_no_overflow :
  assert property (@(posedge clk) disable iff (!rst_n) push |-> !full)
  else $error("af_fifo: push while full");

  a_no_underflow :
  assert property (@(posedge clk) disable iff (!rst_n) pop |-> !empty)
  else $error("af_fifo: pop while empty");

  a_pointers_match :
  assert property (@(posedge clk) disable iff (!rst_n) (empty || full) |-> (wr_ptr == rd_ptr))
  else $error("af_fifo: empty or full with pointers apart");

endmodule
