// Fixed header bytes of the frame parser
//
// Each header byte has a one-hot lane select for the next beat, registered, so the beat needs no
// compare or subtract of the count, whose bits would otherwise drive every position. A start of
// frame beat places its bytes by the start lane, and the selects are cleared at the frame end. A
// byte not in the beat is read from its register, so the view holds every byte that has arrived.
module af_hdr_capture
  import af_pkg::*;
#(
    parameter int unsigned CAP_FIRST = 12,
    parameter int unsigned CAP_LAST  = 41
) (
    input  logic                               clk,
    input  logic                               rst_n,
    input  logic [        BEAT_BYTES-1:0][7:0] data,
    input  logic [        BEAT_BYTES-1:0]      keep,
    input  logic                               sof_raw,
    input  logic [$clog2(BEAT_BYTES)-1:0]      sof_idx,
    input  logic                               act,
    input  logic                               frame_end,
    input  logic [             LEN_W-1:0]      count,
    output logic [        BEAT_BYTES-1:0]      sof_at,
    output logic [    CAP_LAST:CAP_FIRST][7:0] view,
    output logic [    CAP_LAST:CAP_FIRST]      got
);

  localparam int unsigned IDX_W = $clog2(BEAT_BYTES);
  localparam int unsigned ALIGN = 4;
  localparam int unsigned ALIGN_W = $clog2(ALIGN);
  localparam int unsigned GROUPS = BEAT_BYTES / ALIGN;

  typedef logic [LEN_W-1:0] len_t;

  logic [CAP_LAST:CAP_FIRST][7:0] cap_q;
  logic [CAP_LAST:CAP_FIRST][GROUPS-1:0] sel_next;
  logic [CAP_LAST:CAP_FIRST] past_next;
  logic [CAP_LAST:CAP_FIRST][GROUPS-1:0] sel_q;
  logic [CAP_LAST:CAP_FIRST] past_q;

  // The header bytes lie below the shortest maximum length, so the raw keep is enough here. A
  // frame starts at byte 0 or 4 of a block and every beat but its last ends on a block, so a byte
  // only ever takes the lanes of its own position modulo 4.
  always_comb begin
    for (int k = 0; k < int'(BEAT_BYTES); k++) begin
      sof_at[k] = sof_raw && (sof_idx == IDX_W'(unsigned'(k)));
    end

    for (int position = int'(CAP_FIRST); position <= int'(CAP_LAST); position++) begin
      logic [BEAT_BYTES-1:0] hit;
      logic [7:0] picked;
      past_next[position] = count > len_t'(position);
      hit = '0;
      for (int g = 0; g < int'(GROUPS); g++) begin
        int k;
        k = position % int'(ALIGN) + g * int'(ALIGN);
        sel_next[position][g] = (k <= position) && (count == len_t'(position - k));
        hit[k] = sel_q[position][g];
        if (k >= position) begin
          hit[k] = hit[k] || sof_at[k-position];
        end
        hit[k] = hit[k] && keep[k];
      end
      picked = '0;
      for (int k = 0; k < int'(BEAT_BYTES); k++) begin
        picked = picked | (hit[k] ? data[k] : '0);
      end
      view[position] = (hit != '0) ? picked : cap_q[position];
      got[position]  = (hit != '0) || past_q[position];
    end
  end

  // header bytes and selects
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cap_q  <= '0;
      sel_q  <= '0;
      past_q <= '0;
    end else if (act) begin
      cap_q  <= view;
      sel_q  <= sel_next;
      past_q <= past_next;
      if (frame_end) begin
        sel_q  <= '0;
        past_q <= '0;
      end
    end
  end

  // checks
  a_count_aligned :
  assert property (@(posedge clk) disable iff (!rst_n)
      act && !frame_end |-> (count[ALIGN_W-1:0] == '0))
  else $error("frame continues from a byte count off a four-byte boundary");

endmodule
