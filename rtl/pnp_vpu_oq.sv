// Post-processing output queue

module pnp_vpu_oq
  import pnp_pkg::*;
  import pnp_vpu_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,
    input logic i_clear,
    input logic i_push,
    input logic [WORDS-1:0] i_word_valid,
    input spad_addr_t [WORDS-1:0] i_addr,
    input spad_word_t [WORDS-1:0] i_data,
    input logic i_last,
    input logic i_ctx,
    output logic [WORDS-1:0] o_spw_valid,
    output spad_addr_t [WORDS-1:0] o_spw_addr,
    output spad_word_t [WORDS-1:0] o_spw_data,
    input logic [WORDS-1:0] i_spw_gnt,
    input logic i_launch,
    output logic o_room,
    input job_t [CTXS-1:0] i_job,
    output logic o_job_end,
    output logic o_job_end_ctx,
    output logic o_job_done_valid,
    output job_t o_job_done,
    output logic o_empty
);

  localparam int unsigned DEPTH = 32;
  localparam int unsigned AW = $clog2(DEPTH);

  // Output words of one beat
  typedef struct packed {
    logic [WORDS-1:0] valid;
    spad_addr_t [WORDS-1:0] addr;
    spad_word_t [WORDS-1:0] data;
    logic last;
    logic ctx;
  } entry_t;

  entry_t [DEPTH-1:0] oq_r;
  logic [DEPTH-1:0] oq_load;
  logic [AW:0] oq_wr_r;
  logic [AW:0] oq_rd_r;
  logic [WORDS-1:0] oq_done_r;
  logic [AW:0] credit_r;
  entry_t oq_in;
  entry_t oq_head;
  logic oq_empty;
  logic oq_pop;
  logic job_done_valid_r;
  job_t job_done_r;

  assign oq_in.valid = i_word_valid;
  assign oq_in.addr = i_addr;
  assign oq_in.data = i_data;
  assign oq_in.last = i_last;
  assign oq_in.ctx = i_ctx;

  // One entry per beat, each word on its own write lane
  assign oq_empty = oq_wr_r == oq_rd_r;
  assign oq_head = oq_r[oq_rd_r[AW-1:0]];
  assign oq_pop = ~oq_empty & (&(~oq_head.valid | oq_done_r | i_spw_gnt));

  // Write the output queue as separate registers
  always_comb begin
    for (int e = 0; e < DEPTH; e++) begin
      oq_load[e] = i_push & (oq_wr_r[AW-1:0] == AW'(e));
    end
  end

  for (genvar e = 0; e < DEPTH; e++) begin : g_oq
    always_ff @(posedge i_clk) begin
      if (oq_load[e]) begin
        oq_r[e] <= oq_in;
      end
    end
  end

  // Count launched beats against the free entries
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      oq_wr_r <= '0;
      oq_rd_r <= '0;
      oq_done_r <= '0;
      credit_r <= '0;
      job_done_valid_r <= 1'b0;
    end else if (i_clear) begin
      oq_wr_r <= '0;
      oq_rd_r <= '0;
      oq_done_r <= '0;
      credit_r <= '0;
      job_done_valid_r <= 1'b0;
    end else begin
      if (i_push) begin
        oq_wr_r <= oq_wr_r + 1'b1;
      end
      if (oq_pop) begin
        oq_rd_r   <= oq_rd_r + 1'b1;
        oq_done_r <= '0;
      end else begin
        oq_done_r <= oq_done_r | (o_spw_valid & i_spw_gnt);
      end
      credit_r <= credit_r + (AW + 1)'(i_launch) - (AW + 1)'(oq_pop);
      job_done_valid_r <= oq_pop & oq_head.last;
    end
  end

  always_ff @(posedge i_clk) begin
    if (oq_pop && oq_head.last) begin
      job_done_r <= i_job[oq_head.ctx];
    end
  end

  always_comb begin
    for (int w = 0; w < WORDS; w++) begin
      o_spw_valid[w] = ~oq_empty & oq_head.valid[w] & ~oq_done_r[w];
      o_spw_addr[w]  = oq_head.addr[w];
      o_spw_data[w]  = oq_head.data[w];
    end
  end

  assign o_room = credit_r != (AW + 1)'(DEPTH);
  assign o_job_end = oq_pop & oq_head.last;
  assign o_job_end_ctx = oq_head.ctx;
  assign o_job_done_valid = job_done_valid_r;
  assign o_job_done = job_done_r;
  assign o_empty = oq_empty;

`ifndef SYNTHESIS
  // No output word is dropped
  property p_oq_room;
    @(posedge i_clk) disable iff (!i_rst_n || i_clear)
    i_push |-> (oq_wr_r - oq_rd_r) < (AW + 1)'(DEPTH) || oq_pop;
  endproperty
  a_oq_room :
  assert property (p_oq_room);
`endif

endmodule
