// Single-port RAM with registered read data. Up to 4,096 bits it is built from flops. Above that
// it tiles the ASAP7 fakeram7_256x256 macro when the width is a multiple of 256, and otherwise
// fakeram_256x128 with the top column padded. rdata holds the word of the last read through idle
// cycles and is undefined after a write.
module af_ram_sp #(
    parameter  int unsigned WORDS  = 256,
    parameter  int unsigned WIDTH  = 128,
    localparam int unsigned ADDR_W = unsigned'((WORDS > 1) ? $clog2(WORDS) : 1)
) (
    input  logic              clk,
    input  logic              en,
    input  logic              we,
    input  logic [ADDR_W-1:0] addr,
    input  logic [ WIDTH-1:0] wdata,
    output logic [ WIDTH-1:0] rdata
);

  localparam int unsigned FLOP_LIMIT_BITS = 4096;
  localparam int unsigned MACRO_WORDS = 256;
  localparam int unsigned MACRO_ADDR_W = 8;
  localparam int unsigned WIDE_MACRO_W = 256;
  localparam int unsigned NARROW_MACRO_W = 128;
  localparam bit USE_FLOPS = (WORDS * WIDTH <= FLOP_LIMIT_BITS);
  localparam bit USE_WIDE = (WIDTH % WIDE_MACRO_W == 0);
  localparam int unsigned MACRO_W = USE_WIDE ? WIDE_MACRO_W : NARROW_MACRO_W;
  localparam int unsigned ROWS = (WORDS + MACRO_WORDS - 1) / MACRO_WORDS;
  localparam int unsigned COLS = (WIDTH + MACRO_W - 1) / MACRO_W;
  localparam int unsigned ROW_W = unsigned'((ROWS > 1) ? $clog2(ROWS) : 1);
  localparam bit MACRO_FITS = (WORDS % MACRO_WORDS == 0) && (WORDS == (1 << ADDR_W));

  if (USE_FLOPS) begin : g_flops
    logic [WIDTH-1:0] mem[WORDS];

    always_ff @(posedge clk) begin
      if (en) begin
        if (we) begin
          mem[addr] <= wdata;
        end else begin
          rdata <= mem[addr];
        end
      end
    end

  end else if (MACRO_FITS) begin : g_macros
    logic [ROW_W-1:0] row;
    logic [MACRO_ADDR_W-1:0] macro_addr;
    logic [COLS*MACRO_W-1:0] wide_wdata;
    logic [ROWS-1:0][COLS*MACRO_W-1:0] row_rdata;
    logic [COLS*MACRO_W-1:0] wide_rdata;

    assign macro_addr = addr[MACRO_ADDR_W-1:0];
    always_comb begin
      wide_wdata = '0;
      wide_wdata[WIDTH-1:0] = wdata;
    end

    if (ROWS > 1) begin : g_row
      logic [ROW_W-1:0] read_row;

      assign row = addr[ADDR_W-1:MACRO_ADDR_W];

      // row of the last read selects the output
      always_ff @(posedge clk) begin
        if (en && !we) begin
          read_row <= row;
        end
      end

      assign wide_rdata = row_rdata[read_row];
    end else begin : g_one_row
      assign row = '0;
      assign wide_rdata = row_rdata[0];
    end

    for (genvar r = 0; r < ROWS; r++) begin : g_row_tile
      for (genvar c = 0; c < COLS; c++) begin : g_col_tile
        if (USE_WIDE) begin : g_wide
          fakeram7_256x256 u_macro (
              .clk    (clk),
              .ce_in  (en && (row == ROW_W'(unsigned'(r)))),
              .we_in  (we),
              .addr_in(macro_addr),
              .wd_in  (wide_wdata[c*MACRO_W+:MACRO_W]),
              .rd_out (row_rdata[r][c*MACRO_W+:MACRO_W])
          );
        end else begin : g_narrow
          fakeram_256x128 u_macro (
              .clk    (clk),
              .ce_in  (en && (row == ROW_W'(unsigned'(r)))),
              .we_in  (we),
              .addr_in(macro_addr),
              .wd_in  (wide_wdata[c*MACRO_W+:MACRO_W]),
              .rd_out (row_rdata[r][c*MACRO_W+:MACRO_W])
          );
        end
      end
    end

    assign rdata = wide_rdata[WIDTH-1:0];

  end else begin : g_unmapped
    $error("af_ram_sp: no macro mapping for %0d words of %0d bits", WORDS, WIDTH);
  end

endmodule
