// Scratchpad, weight and parameter buffers

module pnp_spad
  import pnp_pkg::*;
#(
    parameter int unsigned LINES = SPAD_LINES,
    parameter int unsigned WBUF_WORDS = WBUF_HALF_WORDS
) (
    input logic i_clk,
    input logic i_rst_n,
    input logic [ITX_PORTS-1:0] i_itx_valid,
    input spad_addr_t [ITX_PORTS-1:0] i_itx_addr,
    output logic [ITX_PORTS-1:0] o_itx_gnt,
    output spad_word_t [ITX_PORTS-1:0] o_itx_rdata,
    output logic [ITX_PORTS-1:0] o_itx_rvalid,
    input logic [VPU_WR_PORTS-1:0] i_vpw_valid,
    input spad_addr_t [VPU_WR_PORTS-1:0] i_vpw_addr,
    input spad_word_t [VPU_WR_PORTS-1:0] i_vpw_data,
    output logic [VPU_WR_PORTS-1:0] o_vpw_gnt,
    input logic [VPU_RD_PORTS-1:0] i_vpr_valid,
    input spad_addr_t [VPU_RD_PORTS-1:0] i_vpr_addr,
    output logic [VPU_RD_PORTS-1:0] o_vpr_gnt,
    output spad_word_t [VPU_RD_PORTS-1:0] o_vpr_rdata,
    output logic [VPU_RD_PORTS-1:0] o_vpr_rvalid,
    input logic [DMA_WR_PORTS-1:0] i_dmw_valid,
    input spad_addr_t [DMA_WR_PORTS-1:0] i_dmw_addr,
    input spad_word_t [DMA_WR_PORTS-1:0] i_dmw_data,
    output logic [DMA_WR_PORTS-1:0] o_dmw_gnt,
    input logic [DMA_RD_PORTS-1:0] i_dmr_valid,
    input spad_addr_t [DMA_RD_PORTS-1:0] i_dmr_addr,
    output logic [DMA_RD_PORTS-1:0] o_dmr_gnt,
    output spad_word_t [DMA_RD_PORTS-1:0] o_dmr_rdata,
    output logic [DMA_RD_PORTS-1:0] o_dmr_rvalid,
    input logic i_wbw_valid,
    input wbuf_addr_t i_wbw_addr,
    input wbuf_word_t i_wbw_data,
    input logic i_wbr_valid,
    input wbuf_addr_t i_wbr_addr,
    output wbuf_word_t [1:0] o_wbr_rdata,
    output logic o_wbr_rvalid,
    input logic i_pbw_valid,
    input pbuf_addr_t i_pbw_addr,
    input pbuf_word_t i_pbw_data,
    input logic i_pbr_valid,
    input pbuf_addr_t i_pbr_addr,
    output pbuf_word_t o_pbr_rdata,
    output logic o_pbr_rvalid
);

  localparam int unsigned VPW_BASE = ITX_PORTS;
  localparam int unsigned VPR_BASE = VPW_BASE + VPU_WR_PORTS;
  localparam int unsigned DMW_BASE = VPR_BASE + VPU_RD_PORTS;
  localparam int unsigned DMR_BASE = DMW_BASE + DMA_WR_PORTS;
  localparam int unsigned REQS = DMR_BASE + DMA_RD_PORTS;
  localparam int unsigned BANK_W = $clog2(SPAD_BANKS);
  localparam int unsigned RAM_AW = $clog2(LINES);

  typedef logic [BANK_W-1:0] bank_t;
  typedef logic [SPAD_LINE_AW-1:0] line_t;

  // Writing lanes
  function automatic logic [REQS-1:0] writer_lanes();
    logic [REQS-1:0] lanes;
    lanes = '0;
    for (int l = 0; l < REQS; l++) begin
      lanes[l] = ((l >= VPW_BASE) && (l < VPR_BASE)) || ((l >= DMW_BASE) && (l < DMR_BASE));
    end
    return lanes;
  endfunction

  localparam logic [REQS-1:0] WRITERS = writer_lanes();

  logic [REQS-1:0] req_valid;
  spad_addr_t [REQS-1:0] req_addr;
  spad_word_t [REQS-1:0] req_data;
  bank_t [REQS-1:0] req_bank;
  logic [REQS-1:0] gnt;

  logic [SPAD_BANKS-1:0][REQS-1:0] bank_sel;
  logic [SPAD_BANKS-1:0] bank_en_nxt;
  logic [SPAD_BANKS-1:0] bank_we_nxt;
  line_t [SPAD_BANKS-1:0] bank_line_nxt;
  spad_word_t [SPAD_BANKS-1:0] bank_wdata_nxt;
  logic [SPAD_BANKS-1:0] bank_en_r;
  logic [SPAD_BANKS-1:0] bank_we_r;
  line_t [SPAD_BANKS-1:0] bank_line_r;
  spad_word_t [SPAD_BANKS-1:0] bank_wdata_r;
  spad_word_t [SPAD_BANKS-1:0] bank_rdata;

  logic [SPAD_RD_LAT-1:0][REQS-1:0] ret_valid_r;
  bank_t [SPAD_RD_LAT-1:0][REQS-1:0] ret_bank_r;
  logic [REQS-1:0] ret_valid;
  spad_word_t [REQS-1:0] ret_data;

  // Gather requester lanes
  always_comb begin
    req_valid = '0;
    req_addr  = '0;
    req_data  = '0;
    for (int l = 0; l < ITX_PORTS; l++) begin
      req_valid[l] = i_itx_valid[l];
      req_addr[l]  = i_itx_addr[l];
    end
    for (int l = 0; l < VPU_WR_PORTS; l++) begin
      req_valid[VPW_BASE+l] = i_vpw_valid[l];
      req_addr[VPW_BASE+l]  = i_vpw_addr[l];
      req_data[VPW_BASE+l]  = i_vpw_data[l];
    end
    for (int l = 0; l < VPU_RD_PORTS; l++) begin
      req_valid[VPR_BASE+l] = i_vpr_valid[l];
      req_addr[VPR_BASE+l]  = i_vpr_addr[l];
    end
    for (int l = 0; l < DMA_WR_PORTS; l++) begin
      req_valid[DMW_BASE+l] = i_dmw_valid[l];
      req_addr[DMW_BASE+l]  = i_dmw_addr[l];
      req_data[DMW_BASE+l]  = i_dmw_data[l];
    end
    for (int l = 0; l < DMA_RD_PORTS; l++) begin
      req_valid[DMR_BASE+l] = i_dmr_valid[l];
      req_addr[DMR_BASE+l]  = i_dmr_addr[l];
    end
    for (int l = 0; l < REQS; l++) begin
      req_bank[l] = req_addr[l][BANK_W-1:0];
    end
  end

  pnp_spad_arb #(
      .REQS    (REQS),
      .HOT_REQS(ITX_PORTS),
      .BANK_W  (BANK_W)
  ) u_arb (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(req_valid),
      .i_bank (req_bank),
      .o_gnt  (gnt)
  );

  // Build bank commands
  always_comb begin
    for (int b = 0; b < SPAD_BANKS; b++) begin
      bank_line_nxt[b]  = '0;
      bank_wdata_nxt[b] = '0;
      for (int l = 0; l < REQS; l++) begin
        bank_sel[b][l] = gnt[l] && (req_bank[l] == bank_t'(b));
        if (bank_sel[b][l]) begin
          bank_line_nxt[b] = bank_line_nxt[b] | req_addr[l][SPAD_AW-1:BANK_W];
          if (WRITERS[l]) begin
            bank_wdata_nxt[b] = bank_wdata_nxt[b] | req_data[l];
          end
        end
      end
      bank_en_nxt[b] = |bank_sel[b];
      bank_we_nxt[b] = |(bank_sel[b] & WRITERS);
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      bank_en_r <= '0;
      bank_we_r <= '0;
    end else begin
      bank_en_r <= bank_en_nxt;
      bank_we_r <= bank_we_nxt;
    end
  end

  always_ff @(posedge i_clk) begin
    bank_line_r  <= bank_line_nxt;
    bank_wdata_r <= bank_wdata_nxt;
  end

  // Activation banks
  for (genvar b = 0; b < SPAD_BANKS; b++) begin : g_bank
    pnp_ram_1p #(
        .DEPTH(LINES),
        .WIDTH(SPAD_WW)
    ) u_ram (
        .i_clk  (i_clk),
        .i_en   (bank_en_r[b]),
        .i_we   (bank_we_r[b]),
        .i_addr (bank_line_r[b][RAM_AW-1:0]),
        .i_wdata(bank_wdata_r[b]),
        .o_rdata(bank_rdata[b])
    );
  end

  // Return reads to lanes
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      ret_valid_r <= '0;
    end else begin
      ret_valid_r[0] <= gnt & ~WRITERS;
      for (int s = 1; s < SPAD_RD_LAT; s++) begin
        ret_valid_r[s] <= ret_valid_r[s-1];
      end
    end
  end

  always_ff @(posedge i_clk) begin
    ret_bank_r[0] <= req_bank;
    for (int s = 1; s < SPAD_RD_LAT; s++) begin
      ret_bank_r[s] <= ret_bank_r[s-1];
    end
  end

  always_comb begin
    for (int l = 0; l < REQS; l++) begin
      ret_valid[l] = ret_valid_r[SPAD_RD_LAT-1][l];
      ret_data[l]  = bank_rdata[ret_bank_r[SPAD_RD_LAT-1][l]];
    end
  end

  // Return grants and data
  always_comb begin
    for (int l = 0; l < ITX_PORTS; l++) begin
      o_itx_gnt[l] = gnt[l];
      o_itx_rdata[l] = ret_data[l];
      o_itx_rvalid[l] = ret_valid[l];
    end
    for (int l = 0; l < VPU_WR_PORTS; l++) begin
      o_vpw_gnt[l] = gnt[VPW_BASE+l];
    end
    for (int l = 0; l < VPU_RD_PORTS; l++) begin
      o_vpr_gnt[l] = gnt[VPR_BASE+l];
      o_vpr_rdata[l] = ret_data[VPR_BASE+l];
      o_vpr_rvalid[l] = ret_valid[VPR_BASE+l];
    end
    for (int l = 0; l < DMA_WR_PORTS; l++) begin
      o_dmw_gnt[l] = gnt[DMW_BASE+l];
    end
    for (int l = 0; l < DMA_RD_PORTS; l++) begin
      o_dmr_gnt[l] = gnt[DMR_BASE+l];
      o_dmr_rdata[l] = ret_data[DMR_BASE+l];
      o_dmr_rvalid[l] = ret_valid[DMR_BASE+l];
    end
  end

  pnp_spad_wbuf #(
      .HALF_WORDS(WBUF_WORDS)
  ) u_wbuf (
      .i_clk     (i_clk),
      .i_rst_n   (i_rst_n),
      .i_wr_valid(i_wbw_valid),
      .i_wr_addr (i_wbw_addr),
      .i_wr_data (i_wbw_data),
      .i_rd_valid(i_wbr_valid),
      .i_rd_addr (i_wbr_addr),
      .o_rd_data (o_wbr_rdata),
      .o_rd_valid(o_wbr_rvalid)
  );

  pnp_spad_pbuf u_pbuf (
      .i_clk     (i_clk),
      .i_rst_n   (i_rst_n),
      .i_wr_valid(i_pbw_valid),
      .i_wr_addr (i_pbw_addr),
      .i_wr_data (i_pbw_data),
      .i_rd_valid(i_pbr_valid),
      .i_rd_addr (i_pbr_addr),
      .o_rd_data (o_pbr_rdata),
      .o_rd_valid(o_pbr_rvalid)
  );

  // Assertions
  if (SPAD_RD_LAT != 2) begin : g_latency_check
    $error("the RAM stage and the output register give a read latency of two");
  end

  if (LINES > SPAD_LINES || LINES != 2 ** RAM_AW) begin : g_lines_check
    $error("a bank holds a power of two lines, at most SPAD_LINES");
  end

  for (genvar b = 0; b < SPAD_BANKS; b++) begin : g_bank_checks
    a_one_access :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(bank_sel[b]));
  end

  for (genvar l = 0; l < REQS; l++) begin : g_lane_checks
    a_request_held :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        req_valid[l] && !gnt[l] |=> req_valid[l] && $stable(
        req_addr[l]
    ) && $stable(
        req_data[l]
    ));

    if (WRITERS[l]) begin : g_writer
      a_write_reaches_bank :
      assert property (@(posedge i_clk) disable iff (!i_rst_n) gnt[l] |=> bank_we_r[$past(
          req_bank[l]
      )] && (bank_line_r[$past(
          req_bank[l]
      )] == $past(
          req_addr[l][SPAD_AW-1:BANK_W]
      )) && (bank_wdata_r[$past(
          req_bank[l]
      )] == $past(
          req_data[l]
      )));
    end else begin : g_reader
      a_read_latency :
      assert property (@(posedge i_clk) disable iff (!i_rst_n)
          gnt[l] |-> ##SPAD_RD_LAT ret_valid[l]);
    end
  end

endmodule
