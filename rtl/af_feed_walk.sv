// Feed message walk: follows the length prefixes of a UDP payload from payload offset 8
//
// Each step reads one length prefix in the beat and moves the next start on by it, and a message
// whose type byte is in the beat is given out with its start and length. A length split over two
// beats keeps its low byte, and a type byte that falls in a later beat than its length waits
// there. A short length, or a message or length field that runs past the payload end, stops the
// walk for the rest of the frame.
module af_feed_walk
  import af_pkg::*;
#(
    // length prefixes read per beat: 1 for 8-byte beats, 2 for 16-byte beats
    parameter int unsigned STEPS = 1
) (
    input  logic                               clk,
    input  logic                               rst_n,
    input  logic                               act,
    input  logic                               sof,
    input  logic                               on,
    input  logic [       LEN_W-1:0]            pay_len,
    input  logic [       LEN_W-1:0]            offset,
    input  logic [  BEAT_BYTES-1:0]            keep,
    input  logic [  BEAT_BYTES-1:0][      7:0] data,
    output logic [BEAT_BYTES/8-1:0]            msg_valid,
    output logic [BEAT_BYTES/8-1:0][LEN_W-1:0] msg_start,
    output logic [BEAT_BYTES/8-1:0][LEN_W-1:0] msg_len,
    output logic [BEAT_BYTES/8-1:0][      7:0] msg_type,
    output logic                               msg_short,
    output logic                               msg_trunc
);

  localparam int unsigned IDX_W = $clog2(BEAT_BYTES);
  localparam int unsigned MSG_SLOTS = BEAT_BYTES / 8;
  localparam int unsigned FEED_HDR = 8;
  localparam int unsigned MSG_MIN = 8;

  typedef logic [LEN_W-1:0] len_t;

  function automatic logic byte_here(input len_t rel, input logic [BEAT_BYTES-1:0] keep_bits);
    return (rel < len_t'(BEAT_BYTES)) && keep_bits[rel[IDX_W-1:0]];
  endfunction

  function automatic logic [7:0] byte_at(input logic [IDX_W-1:0] index,
                                         input logic [BEAT_BYTES-1:0][7:0] bytes);
    return bytes[index];
  endfunction

  logic started_q;
  logic active_q;
  len_t next_q;
  logic have_lo_q;
  logic [7:0] lo_q;
  logic ptype_q;
  len_t pstart_q;
  len_t plen_q;

  logic active_d;
  len_t next_d;
  logic have_lo_d;
  logic [7:0] lo_d;
  logic ptype_d;
  len_t pstart_d;
  len_t plen_d;
  logic overflow;

  // Positions are kept relative to the beat, so a second length in the same beat needs only an
  // add of the first length and no new subtract.
  always_comb begin
    logic run;
    len_t rel;
    logic [16:0] msg_end;
    logic [15:0] length;
    logic [7:0] low;
    int unsigned slot;

    active_d = started_q ? active_q : on;
    next_d = started_q ? next_q : len_t'(FEED_HDR);
    have_lo_d = have_lo_q;
    lo_d = lo_q;
    ptype_d = ptype_q;
    pstart_d = pstart_q;
    plen_d = plen_q;
    msg_valid = '0;
    msg_start = '0;
    msg_len = '0;
    msg_type = '0;
    msg_short = 1'b0;
    msg_trunc = 1'b0;
    overflow = 1'b0;
    slot = 0;
    length = '0;
    msg_end = '0;
    low = '0;

    if (sof || !on) begin
      active_d  = 1'b0;
      have_lo_d = 1'b0;
      ptype_d   = 1'b0;
    end

    // type byte of a message whose length came in an earlier beat
    rel = pstart_d + len_t'(2) - offset;
    if (ptype_d && byte_here(rel, keep)) begin
      msg_valid[slot] = 1'b1;
      msg_start[slot] = pstart_d;
      msg_len[slot] = plen_d;
      msg_type[slot] = byte_at(IDX_W'(rel), data);
      slot = slot + 1;
      ptype_d = 1'b0;
    end

    // length prefixes
    run = active_d;
    rel = next_d - offset;
    for (int step = 0; step < int'(STEPS); step++) begin
      if (run) begin
        if (next_d == pay_len) begin
          active_d = 1'b0;
          run = 1'b0;
        end else if (next_d + len_t'(1) == pay_len) begin
          if (byte_here(rel, keep)) begin
            msg_trunc = 1'b1;
            active_d  = 1'b0;
          end
          run = 1'b0;
        end else if ((have_lo_d || byte_here(rel, keep)) && byte_here(rel + len_t'(1), keep)) begin
          low = have_lo_d ? lo_d : byte_at(IDX_W'(rel), data);
          length = {byte_at(IDX_W'(rel + len_t'(1)), data), low};
          msg_end = {5'd0, next_d} + {1'b0, length};
          have_lo_d = 1'b0;
          if (length < 16'(MSG_MIN)) begin
            msg_short = 1'b1;
            active_d = 1'b0;
            run = 1'b0;
          end else if (msg_end > {5'd0, pay_len}) begin
            msg_trunc = 1'b1;
            active_d = 1'b0;
            run = 1'b0;
          end else begin
            if (byte_here(rel + len_t'(2), keep)) begin
              overflow = slot >= MSG_SLOTS;
              msg_valid[slot] = 1'b1;
              msg_start[slot] = next_d;
              msg_len[slot] = len_t'(length);
              msg_type[slot] = byte_at(IDX_W'(rel + len_t'(2)), data);
              slot = slot + 1;
            end else begin
              ptype_d  = 1'b1;
              pstart_d = next_d;
              plen_d   = len_t'(length);
            end
            next_d = msg_end[LEN_W-1:0];
            rel = rel + len_t'(length);
          end
        end else begin
          if (byte_here(rel, keep)) begin
            have_lo_d = 1'b1;
            lo_d = byte_at(IDX_W'(rel), data);
          end
          run = 1'b0;
        end
      end
    end

    // the next start can still fall in this beat with its length split over two beats
    if (run) begin
      if (next_d == pay_len) begin
        active_d = 1'b0;
      end else if (byte_here(rel, keep)) begin
        if (next_d + len_t'(1) == pay_len) begin
          msg_trunc = 1'b1;
          active_d  = 1'b0;
        end else begin
          have_lo_d = 1'b1;
          lo_d = byte_at(IDX_W'(rel), data);
        end
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      started_q <= 1'b0;
      active_q <= 1'b0;
      next_q <= '0;
      have_lo_q <= 1'b0;
      lo_q <= '0;
      ptype_q <= 1'b0;
      pstart_q <= '0;
      plen_q <= '0;
    end else if (act) begin
      started_q <= on;
      active_q <= active_d;
      next_q <= next_d;
      have_lo_q <= have_lo_d;
      lo_q <= lo_d;
      ptype_q <= ptype_d;
      pstart_q <= pstart_d;
      plen_q <= plen_d;
    end
  end

  // checks
  property p_message_slots;
    @(posedge clk) disable iff (!rst_n) act |-> !overflow;
  endproperty
  a_message_slots :
  assert property (p_message_slots)
  else $error("more message types in one beat than walk slots");

  // a start left in the beat with its whole length after the last step would be lost
  property p_walk_steps;
    @(posedge clk) disable iff (!rst_n)
      (act && active_d && (next_d != pay_len) && (next_d + len_t'(1) != pay_len))
      |-> !(byte_here(
        next_d - offset, keep
    ) && byte_here(
        next_d + len_t'(1) - offset, keep
    ));
  endproperty
  a_walk_steps :
  assert property (p_walk_steps)
  else $error("a second length prefix in one beat needs STEPS of 2");

endmodule
