// DMA scratchpad read port sharing

// verilator lint_off PINCONNECTEMPTY
// Queue status outputs that a queue's user does not need are left open

module pnp_dma_spr
  import pnp_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,
    input logic [1:0] i_valid,
    input logic [1:0][1:0] i_en,
    input spad_addr_t [1:0][1:0] i_addr,
    output logic [1:0] o_ready,
    output logic [1:0] o_beat_valid,
    output logic [1:0][AXI_DW-1:0] o_beat_data,
    input logic [1:0] i_beat_pop,
    output logic [DMA_RD_PORTS-1:0] o_spr_valid,
    output spad_addr_t [DMA_RD_PORTS-1:0] o_spr_addr,
    input logic [DMA_RD_PORTS-1:0] i_spr_gnt,
    input spad_word_t [DMA_RD_PORTS-1:0] i_spr_rdata,
    input logic [DMA_RD_PORTS-1:0] i_spr_rvalid,
    output logic o_idle
);

  localparam int unsigned DEPTH = 4;

  logic lock_r;
  logic owner_r;
  logic last_r;
  logic [1:0] done_r;
  logic [DMA_RD_PORTS-1:0][SPAD_RD_LAT-1:0] tag_valid_r;
  logic [DMA_RD_PORTS-1:0][SPAD_RD_LAT-1:0] tag_client_r;

  logic [1:0] eligible;
  logic sel;
  logic [1:0] done_eff;
  logic [1:0] present;
  logic all_done;
  logic [1:0] en_full;
  logic [1:0] en_empty;
  logic [1:0][1:0] en_head;
  logic [1:0][1:0] word_empty;
  logic [1:0][1:0] word_push;
  spad_word_t [1:0][1:0] word_head;

  // Hold partial grants, else alternate
  assign eligible = i_valid & ~en_full;

  always_comb begin
    if (lock_r) begin
      sel = owner_r;
    end else if (eligible[0] && eligible[1]) begin
      sel = !last_r;
    end else begin
      sel = eligible[1];
    end
  end

  assign done_eff = lock_r ? done_r : 2'b00;
  assign present = {2{lock_r || eligible[sel]}} & {2{i_valid[sel]}} & i_en[sel] & ~done_eff;
  assign all_done = (lock_r || eligible[sel]) && i_valid[sel] &&
      ((~i_en[sel] | done_eff | (i_spr_gnt & present)) == 2'b11);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      lock_r  <= 1'b0;
      owner_r <= 1'b0;
      last_r  <= 1'b0;
      done_r  <= 2'b00;
    end else if (all_done) begin
      lock_r <= 1'b0;
      last_r <= sel;
      done_r <= 2'b00;
    end else if ((lock_r || eligible[sel]) && i_valid[sel]) begin
      lock_r  <= 1'b1;
      owner_r <= sel;
      done_r  <= done_eff | (i_spr_gnt & present);
    end
  end

  always_comb begin
    o_ready = 2'b00;
    o_ready[sel] = all_done;
  end

  assign o_spr_valid = present;
  assign o_spr_addr  = i_addr[sel];

  // Tag granted words by client
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      tag_valid_r  <= '0;
      tag_client_r <= '0;
    end else begin
      for (int w = 0; w < DMA_RD_PORTS; w++) begin
        tag_valid_r[w]  <= {tag_valid_r[w][SPAD_RD_LAT-2:0], i_spr_gnt[w] && present[w]};
        tag_client_r[w] <= {tag_client_r[w][SPAD_RD_LAT-2:0], sel};
      end
    end
  end

  // Client enables and returned words
  for (genvar c = 0; c < 2; c++) begin : g_client
    pnp_fifo #(
        .WIDTH(2),
        .DEPTH(DEPTH)
    ) u_en_fifo (
        .i_clk  (i_clk),
        .i_rst_n(i_rst_n),
        .i_clear(1'b0),
        .i_push (o_ready[c]),
        .i_data (i_en[c]),
        .i_pop  (i_beat_pop[c]),
        .o_data (en_head[c]),
        .o_empty(en_empty[c]),
        .o_full (en_full[c]),
        .o_count()
    );

    for (genvar w = 0; w < DMA_RD_PORTS; w++) begin : g_word
      assign word_push[c][w] = i_spr_rvalid[w] && tag_valid_r[w][SPAD_RD_LAT-1] &&
          (tag_client_r[w][SPAD_RD_LAT-1] == c[0]);

      pnp_fifo #(
          .WIDTH(SPAD_WW),
          .DEPTH(DEPTH)
      ) u_word_fifo (
          .i_clk  (i_clk),
          .i_rst_n(i_rst_n),
          .i_clear(1'b0),
          .i_push (word_push[c][w]),
          .i_data (i_spr_rdata[w]),
          .i_pop  (i_beat_pop[c] && en_head[c][w]),
          .o_data (word_head[c][w]),
          .o_empty(word_empty[c][w]),
          .o_full (),
          .o_count()
      );
    end

    assign o_beat_valid[c] = !en_empty[c] && !(en_head[c][0] && word_empty[c][0]) &&
        !(en_head[c][1] && word_empty[c][1]);
    assign o_beat_data[c] = {word_head[c][1], word_head[c][0]};
  end

  assign o_idle = (en_empty == 2'b11) && !lock_r && (tag_valid_r == '0);

  assert property (@(posedge i_clk) disable iff (!i_rst_n) lock_r |-> i_valid[owner_r])
  else $error("pnp_dma_spr: locked request withdrawn");
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (i_spr_gnt & ~o_spr_valid) == '0)
  else $error("pnp_dma_spr: grant without a request");
  for (genvar w = 0; w < DMA_RD_PORTS; w++) begin : g_check
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
                     i_spr_rvalid[w] == tag_valid_r[w][SPAD_RD_LAT-1])
    else $error("pnp_dma_spr: read data on lane %0d out of step with its grant", w);
  end

  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_beat_pop[0] |-> o_beat_valid[0])
  else $error("pnp_dma_spr: load beat taken before it arrived");
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_beat_pop[1] |-> o_beat_valid[1])
  else $error("pnp_dma_spr: store beat taken before it arrived");

endmodule

// verilator lint_on PINCONNECTEMPTY
