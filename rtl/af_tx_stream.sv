// TX block stream with two writes and two reads per cycle
//
// Blocks alternate between two show-ahead FIFOs, so a 16-byte line can go in as two blocks in one
// cycle and the taker can pull two blocks in one cycle. Slot 0 is the head of the FIFO whose turn
// it is to be read, and slot 1 the head of the other. The free slot at each write pointer takes
// its block in every cycle and a write only moves the pointer, so the late write count reaches a
// few flops rather than every stored bit.
module af_tx_stream
  import af_pkg::*;
#(
    parameter type txblk_t = af_pkg::af_txblk_t,
    parameter int unsigned HALF_DEPTH = 4
) (
    input  logic                clk,
    input  logic                rst_n,
    input  logic   [       1:0] write_count,
    input  txblk_t [       1:0] write_blk,
    output logic                room_one,
    output logic                room_two,
    output logic                empty,
    output logic   [       1:0] last_count,
    output txblk_t              blk        [SLOTS],
    input  logic   [TAKE_W-1:0] blk_take
);

  localparam int unsigned PTR_W = (HALF_DEPTH > 1) ? $clog2(HALF_DEPTH) : 1;
  localparam int unsigned COUNT_W = $clog2(HALF_DEPTH + 1);
  localparam logic [PTR_W-1:0] LAST_PTR = PTR_W'(HALF_DEPTH - 1);
  localparam logic [COUNT_W-1:0] FULL_COUNT = COUNT_W'(HALF_DEPTH);
  localparam logic [TAKE_W-1:0] TAKE_ONE = 1;
  localparam logic [TAKE_W-1:0] TAKE_TWO = 2;

  logic [1:0] push;
  txblk_t [1:0] wdata;
  logic [1:0] pop;
  txblk_t [1:0] rdata;
  logic [1:0] full;
  logic [1:0] half_empty;
  logic [1:0][COUNT_W-1:0] count;
  logic [1:0][PTR_W-1:0] wr_ptr;
  logic [1:0][PTR_W-1:0] rd_ptr;
  logic wr_sel_q;
  logic rd_sel_q;
  logic [SLOTS-1:0] slot_valid;

  for (genvar half = 0; half < 2; half++) begin : g_half
    txblk_t mem[HALF_DEPTH];

    assign full[half] = (count[half] == FULL_COUNT);
    assign half_empty[half] = (count[half] == '0);
    assign rdata[half] = mem[rd_ptr[half]];

    // storage, written into the free slot whether or not it is pushed
    always_ff @(posedge clk) begin
      if (!full[half]) begin
        mem[wr_ptr[half]] <= wdata[half];
      end
    end

    // pointers and count
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        wr_ptr[half] <= '0;
        rd_ptr[half] <= '0;
        count[half]  <= '0;
      end else begin
        if (push[half]) begin
          wr_ptr[half] <= (wr_ptr[half] == LAST_PTR) ? '0 : wr_ptr[half] + 1'b1;
        end
        if (pop[half]) begin
          rd_ptr[half] <= (rd_ptr[half] == LAST_PTR) ? '0 : rd_ptr[half] + 1'b1;
        end
        if (push[half] && !pop[half]) begin
          count[half] <= count[half] + 1'b1;
        end else if (pop[half] && !push[half]) begin
          count[half] <= count[half] - 1'b1;
        end
      end
    end
  end

  assign room_one = !full[wr_sel_q];
  assign room_two = !full[0] && !full[1];
  assign empty = half_empty[0] && half_empty[1];

  // write, first block into the FIFO whose turn it is
  always_comb begin
    push = '0;
    wdata[0] = wr_sel_q ? write_blk[1] : write_blk[0];
    wdata[1] = wr_sel_q ? write_blk[0] : write_blk[1];
    if (write_count == 2'd2) begin
      push = 2'b11;
    end else if (write_count == 2'd1) begin
      push[wr_sel_q] = 1'b1;
    end
  end

  // read, slot 0 from the FIFO whose turn it is
  assign slot_valid[0] = !half_empty[rd_sel_q];
  assign slot_valid[1] = !half_empty[rd_sel_q] && !half_empty[!rd_sel_q];
  assign blk[0] = slot_valid[0] ? rdata[rd_sel_q] : txblk_t'('0);
  assign blk[1] = slot_valid[1] ? rdata[!rd_sel_q] : txblk_t'('0);

  always_comb begin
    pop = '0;
    if (blk_take == TAKE_TWO) begin
      pop = 2'b11;
    end else if (blk_take == TAKE_ONE) begin
      pop[rd_sel_q] = 1'b1;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wr_sel_q <= 1'b0;
      rd_sel_q <= 1'b0;
    end else begin
      wr_sel_q <= wr_sel_q ^ write_count[0];
      rd_sel_q <= rd_sel_q ^ blk_take[0];
    end
  end

  // frame ends held, so the framer can tell when the rest of the open frame is in the stream
  logic [1:0] last_in;
  logic [1:0] last_out;

  assign last_in = (write_count == 2'd2) ? 2'(write_blk[0].last) + 2'(write_blk[1].last)
                 : (write_count == 2'd1) ? 2'(write_blk[0].last) : 2'd0;
  assign last_out = (blk_take == TAKE_TWO) ? 2'(blk[0].last) + 2'(blk[1].last)
                  : (blk_take == TAKE_ONE) ? 2'(blk[0].last) : 2'd0;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      last_count <= '0;
    end else begin
      last_count <= last_count + last_in - last_out;
    end
  end

  // checks
  a_write_room :
  assert property (@(posedge clk) disable iff (!rst_n)
    ((write_count != 2'd2) || room_two) && ((write_count != 2'd1) || room_one))
  else $error("af_tx_stream: write without room");

  a_write_count :
  assert property (@(posedge clk) disable iff (!rst_n) write_count != 2'd3)
  else $error("af_tx_stream: more than two blocks in one cycle");

  a_halves_in_step :
  assert property (@(posedge clk) disable iff (!rst_n)
    (count[wr_sel_q] == count[!wr_sel_q]) || (count[!wr_sel_q] == count[wr_sel_q] + 1'b1))
  else $error("af_tx_stream: halves out of step");

  a_slot_order :
  assert property (@(posedge clk) disable iff (!rst_n) blk[1].valid |-> blk[0].valid)
  else $error("af_tx_stream: slot 1 offered without slot 0");

  a_take_offered :
  assert property (@(posedge clk) disable iff (!rst_n)
    (blk_take <= TAKE_TWO) && ((blk_take == '0) || slot_valid[0])
    && ((blk_take != TAKE_TWO) || slot_valid[1]))
  else $error("af_tx_stream: more blocks taken than offered");

  a_last_range :
  assert property (@(posedge clk) disable iff (!rst_n) last_count <= 2'd2)
  else $error("af_tx_stream: more than two frame ends held");

  // Every stored block is marked live from its write to its read, so a read of a dead entry is a
  // block taken twice and a write over a live one is a block lost.
  logic [1:0][HALF_DEPTH-1:0] chk_live_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      chk_live_q <= '0;
    end else begin
      for (int unsigned half = 0; half < 2; half++) begin
        if (pop[half]) begin
          chk_live_q[half][rd_ptr[half]] <= 1'b0;
        end
        if (push[half]) begin
          chk_live_q[half][wr_ptr[half]] <= 1'b1;
        end
      end
    end
  end

  a_take_once :
  assert property (@(posedge clk) disable iff (!rst_n)
    (!pop[0] || chk_live_q[0][rd_ptr[0]]) && (!pop[1] || chk_live_q[1][rd_ptr[1]]))
  else $error("af_tx_stream: block taken twice");

  a_write_free :
  assert property (@(posedge clk) disable iff (!rst_n)
    (!push[0] || !chk_live_q[0][wr_ptr[0]]) && (!push[1] || !chk_live_q[1][wr_ptr[1]]))
  else $error("af_tx_stream: block written over one not yet taken");

endmodule
