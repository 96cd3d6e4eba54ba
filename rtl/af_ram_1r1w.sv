// RAM with one write and one registered read port. Up to 4,096 bits it is built from flops, above
// that from tiled ASAP7 fakeregfile_128x64 macros. A read of the address written in the same cycle
// returns the old word. rdata holds the word of the last read through cycles without a read.
module af_ram_1r1w #(
    parameter  int unsigned WORDS  = 256,
    parameter  int unsigned WIDTH  = 128,
    localparam int unsigned ADDR_W = unsigned'((WORDS > 1) ? $clog2(WORDS) : 1)
) (
    input  logic              clk,
    input  logic              we,
    input  logic [ADDR_W-1:0] waddr,
    input  logic [ WIDTH-1:0] wdata,
    input  logic              re,
    input  logic [ADDR_W-1:0] raddr,
    output logic [ WIDTH-1:0] rdata
);

  localparam int unsigned FLOP_LIMIT_BITS = 4096;
  localparam int unsigned MACRO_WORDS = 128;
  localparam int unsigned MACRO_ADDR_W = 7;
  localparam int unsigned MACRO_W = 64;
  localparam bit USE_FLOPS = (WORDS * WIDTH <= FLOP_LIMIT_BITS);
  localparam int unsigned ROWS = (WORDS + MACRO_WORDS - 1) / MACRO_WORDS;
  localparam int unsigned COLS = (WIDTH + MACRO_W - 1) / MACRO_W;
  localparam int unsigned ROW_W = unsigned'((ROWS > 1) ? $clog2(ROWS) : 1);
  localparam bit MACRO_FITS = (WORDS % MACRO_WORDS == 0) && (WORDS == (1 << ADDR_W));

  if (USE_FLOPS) begin : g_flops
    logic [WIDTH-1:0] mem[WORDS];

    // A depth that is not a power of two is written and read word by word, so an address past the
    // end touches nothing and the netlist reads the same as the RTL.
    if (WORDS == (1 << ADDR_W)) begin : g_full
      always_ff @(posedge clk) begin
        if (we) begin
          mem[waddr] <= wdata;
        end
      end

      always_ff @(posedge clk) begin
        if (re) begin
          rdata <= mem[raddr];
        end
      end
    end else begin : g_partial
      always_ff @(posedge clk) begin
        for (int unsigned word = 0; word < WORDS; word++) begin
          if (we && (waddr == ADDR_W'(word))) begin
            mem[word] <= wdata;
          end
        end
      end

      always_ff @(posedge clk) begin
        for (int unsigned word = 0; word < WORDS; word++) begin
          if (re && (raddr == ADDR_W'(word))) begin
            rdata <= mem[word];
          end
        end
      end
    end

  end else if (MACRO_FITS) begin : g_macros
    logic [ROW_W-1:0] write_row;
    logic [ROW_W-1:0] read_row;
    logic [COLS*MACRO_W-1:0] wide_wdata;
    logic [ROWS-1:0][COLS*MACRO_W-1:0] row_rdata;
    logic [COLS*MACRO_W-1:0] wide_rdata;

    always_comb begin
      wide_wdata = '0;
      wide_wdata[WIDTH-1:0] = wdata;
    end

    if (ROWS > 1) begin : g_row
      logic [ROW_W-1:0] read_row_q;

      assign write_row = waddr[ADDR_W-1:MACRO_ADDR_W];
      assign read_row  = raddr[ADDR_W-1:MACRO_ADDR_W];

      // row of the last read selects the output
      always_ff @(posedge clk) begin
        if (re) begin
          read_row_q <= read_row;
        end
      end

      assign wide_rdata = row_rdata[read_row_q];
    end else begin : g_one_row
      assign write_row  = '0;
      assign read_row   = '0;
      assign wide_rdata = row_rdata[0];
    end

    for (genvar r = 0; r < ROWS; r++) begin : g_row_tile
      for (genvar c = 0; c < COLS; c++) begin : g_col_tile
        fakeregfile_128x64 u_macro (
            .wclk     (clk),
            .wen_in   (we && (write_row == ROW_W'(unsigned'(r)))),
            .waddr_in (waddr[MACRO_ADDR_W-1:0]),
            .wdata_in (wide_wdata[c*MACRO_W+:MACRO_W]),
            .wmask_in ('1),
            .rclk     (clk),
            .ren_in   (re && (read_row == ROW_W'(unsigned'(r)))),
            .raddr_in (raddr[MACRO_ADDR_W-1:0]),
            .rdata_out(row_rdata[r][c*MACRO_W+:MACRO_W])
        );
      end
    end

    assign rdata = wide_rdata[WIDTH-1:0];

  end else begin : g_unmapped
    $error("af_ram_1r1w: no macro mapping for %0d words of %0d bits", WORDS, WIDTH);
  end

endmodule
