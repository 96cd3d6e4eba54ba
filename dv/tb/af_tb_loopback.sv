// Stand-in for the port engine in the testbench self-test: locks lane 0 and loops its blocks to TX
`timescale 1ns / 1ps
module af_t2t_top
  import af_tb_pkg::*;
(
    input  logic               clk,
    input  logic               rst_n,
    input  logic [  3:0][65:0] rx_block,
    input  logic [  3:0]       rx_valid,
    output logic [  3:0]       rx_slip,
    input  logic [  3:0]       tx_ready,
    output logic [  3:0][65:0] tx_block,
    output logic [  3:0]       tx_valid,
    input  logic [ 15:0]       s_axil_awaddr,
    input  logic               s_axil_awvalid,
    output logic               s_axil_awready,
    input  logic [ 31:0]       s_axil_wdata,
    input  logic [  3:0]       s_axil_wstrb,
    input  logic               s_axil_wvalid,
    output logic               s_axil_wready,
    output logic [  1:0]       s_axil_bresp,
    output logic               s_axil_bvalid,
    input  logic               s_axil_bready,
    input  logic [ 15:0]       s_axil_araddr,
    input  logic               s_axil_arvalid,
    output logic               s_axil_arready,
    output logic [ 31:0]       s_axil_rdata,
    output logic [  1:0]       s_axil_rresp,
    output logic               s_axil_rvalid,
    input  logic               s_axil_rready,
    output logic [127:0]       m_axis_rx_tdata,
    output logic [ 15:0]       m_axis_rx_tkeep,
    output logic               m_axis_rx_tlast,
    output logic [  0:0]       m_axis_rx_tuser,
    output logic               m_axis_rx_tvalid,
    input  logic               m_axis_rx_tready,
    input  logic [127:0]       s_axis_tx_tdata,
    input  logic [ 15:0]       s_axis_tx_tkeep,
    input  logic               s_axis_tx_tlast,
    input  logic [  0:0]       s_axis_tx_tuser,
    input  logic               s_axis_tx_tvalid,
    output logic               s_axis_tx_tready
);

  assign s_axil_awready = 1'b0;
  assign s_axil_wready = 1'b0;
  assign s_axil_bresp = 2'b00;
  assign s_axil_bvalid = 1'b0;
  assign s_axil_arready = 1'b0;
  assign s_axil_rdata = '0;
  assign s_axil_rresp = 2'b00;
  assign s_axil_rvalid = 1'b0;
  assign m_axis_rx_tdata = '0;
  assign m_axis_rx_tkeep = '0;
  assign m_axis_rx_tlast = 1'b0;
  assign m_axis_rx_tuser = '0;
  assign m_axis_rx_tvalid = 1'b0;
  assign s_axis_tx_tready = 1'b0;

  // header lock with slips
  int good_headers;
  int skip_blocks;
  bit locked;

  // With +LOOP40 the other three lanes lock too, and the TX lanes send the far end's dealt
  // stream as it left, markers included, one round per request.
  bit looping;
  int side_good[4];
  int side_skip[4];
  bit side_locked[4];

  initial looping = $test$plusargs("LOOP40");
  bit [57:0] rx_state;
  bit [57:0] tx_state;
  bit [65:0] fifo[$];
  bit started;

  function automatic bit [65:0] error_line();
    bit [63:0] payload = 64'h1E;
    for (int i = 0; i < 8; i++) payload[8+7*i+:7] = 7'h1E;
    return {payload, 2'b01};
  endfunction

  logic [1:0] reset_sync;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) reset_sync <= '0;
    else reset_sync <= {reset_sync[0], 1'b1};
  end

  always @(posedge clk) begin
    bit [65:0] line;
    bit rx_bit;
    if (!reset_sync[1]) begin
      rx_slip  <= '0;
      tx_valid <= tx_ready;
      for (int lane = 0; lane < 4; lane++) tx_block[lane] <= error_line();
      good_headers = 0;
      skip_blocks = 0;
      locked = 0;
      tx_state = '1;
      fifo.delete();
      started = 0;
      side_good = '{0, 0, 0, 0};
      side_skip = '{0, 0, 0, 0};
      side_locked = '{0, 0, 0, 0};
    end else begin
      rx_slip <= '0;
      for (int lane = 1; lane < 4 && looping; lane++) begin
        if (rx_valid[lane]) begin
          if (side_skip[lane] > 0) begin
            side_skip[lane]--;
          end else if (rx_block[lane][1:0] == 2'b00 || rx_block[lane][1:0] == 2'b11) begin
            side_good[lane] = 0;
            if (!side_locked[lane]) begin
              rx_slip[lane] <= 1'b1;
              side_skip[lane] = 4;
            end
          end else if (!side_locked[lane]) begin
            side_good[lane]++;
            if (side_good[lane] == 64) side_locked[lane] = 1;
          end
        end
      end
      if (rx_valid[0]) begin
        line = rx_block[0];
        if (skip_blocks > 0) begin
          skip_blocks--;
        end else if (line[1:0] == 2'b00 || line[1:0] == 2'b11) begin
          good_headers = 0;
          if (!locked) begin
            rx_slip[0] <= 1'b1;
            skip_blocks = 4;
          end
        end else if (!locked) begin
          good_headers++;
          if (good_headers == 64) locked = 1;
        end
        for (int i = 0; i < 64; i++) begin
          rx_bit = line[i+2];
          line[i+2] = rx_bit ^ rx_state[38] ^ rx_state[57];
          rx_state = {rx_state[56:0], rx_bit};
        end
        if (locked) fifo.push_back(line);
      end

      tx_valid <= tx_ready;
      if (looping && tx_ready == 4'hF) begin
        for (int lane = 0; lane < 4; lane++) begin
          if (loop_queue[lane].size() == 0) tx_block[lane] <= error_line();
          else tx_block[lane] <= loop_queue[lane].pop_front();
        end
      end
      for (int lane = 0; lane < 4 && !looping; lane++) begin
        if (tx_ready[lane]) begin
          line = {56'h0, 8'h1E, 2'b01};
          if (lane == 0) begin
            if (fifo.size() >= 4) started = 1;
            if (started && fifo.size() != 0) line = fifo.pop_front();
            for (int i = 0; i < 64; i++) begin
              line[i+2] = line[i+2] ^ tx_state[38] ^ tx_state[57];
              tx_state  = {tx_state[56:0], line[i+2]};
            end
          end
          tx_block[lane] <= line;
        end
      end
    end
  end

endmodule
