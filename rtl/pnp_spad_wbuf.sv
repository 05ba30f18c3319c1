// Weight buffer

module pnp_spad_wbuf
  import pnp_pkg::*;
#(
    parameter int unsigned HALF_WORDS = WBUF_HALF_WORDS
) (
    input logic i_clk,
    input logic i_rst_n,
    input logic i_wr_valid,
    input wbuf_addr_t i_wr_addr,
    input wbuf_word_t i_wr_data,
    input logic i_rd_valid,
    input wbuf_addr_t i_rd_addr,
    output wbuf_word_t [1:0] o_rd_data,
    output logic o_rd_valid
);

  localparam int unsigned HALVES = 2;
  localparam int unsigned PARITIES = 2;
  localparam int unsigned WORD_AW = WBUF_AW - 1;
  localparam int unsigned LINES = HALF_WORDS / PARITIES;
  localparam int unsigned LINE_AW = $clog2(LINES);
  localparam int unsigned HALF_BIT = WBUF_AW - 1;

  typedef logic [WORD_AW-1:0] word_addr_t;
  typedef logic [LINE_AW-1:0] line_t;

  logic rd_half;
  word_addr_t rd_word;
  line_t rd_line_even;
  line_t rd_line_odd;
  logic wr_half;
  logic wr_odd;
  line_t wr_line;

  logic [HALVES-1:0][PARITIES-1:0] ram_en_nxt;
  logic [HALVES-1:0][PARITIES-1:0] ram_we_nxt;
  line_t [HALVES-1:0][PARITIES-1:0] ram_line_nxt;
  logic [HALVES-1:0][PARITIES-1:0] ram_en_r;
  logic [HALVES-1:0][PARITIES-1:0] ram_we_r;
  line_t [HALVES-1:0][PARITIES-1:0] ram_line_r;
  wbuf_word_t wr_data_r;
  wbuf_word_t [HALVES-1:0][PARITIES-1:0] ram_rdata;

  logic [WBUF_RD_LAT-1:0] rd_valid_r;
  logic [WBUF_RD_LAT-1:0] rd_half_r;
  logic [WBUF_RD_LAT-1:0] rd_odd_r;

  // Split the addresses
  assign rd_half = i_rd_addr[HALF_BIT];
  assign rd_word = i_rd_addr[WORD_AW-1:0];
  assign rd_line_odd = line_t'(rd_word[WORD_AW-1:1]);
  assign rd_line_even = line_t'(rd_word[WORD_AW-1:1]) + line_t'(rd_word[0]);
  assign wr_half = i_wr_addr[HALF_BIT];
  assign wr_odd = i_wr_addr[0];
  assign wr_line = line_t'(i_wr_addr[WORD_AW-1:1]);

  // Steer reads and writes
  always_comb begin
    for (int h = 0; h < HALVES; h++) begin
      for (int p = 0; p < PARITIES; p++) begin
        if (i_wr_valid && (wr_half == h[0]) && (wr_odd == p[0])) begin
          ram_en_nxt[h][p]   = 1'b1;
          ram_we_nxt[h][p]   = 1'b1;
          ram_line_nxt[h][p] = wr_line;
        end else begin
          ram_en_nxt[h][p]   = i_rd_valid && (rd_half == h[0]);
          ram_we_nxt[h][p]   = 1'b0;
          ram_line_nxt[h][p] = (p == 0) ? rd_line_even : rd_line_odd;
        end
      end
    end
  end

  // Register the RAM commands
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      ram_en_r <= '0;
      ram_we_r <= '0;
    end else begin
      ram_en_r <= ram_en_nxt;
      ram_we_r <= ram_we_nxt;
    end
  end

  always_ff @(posedge i_clk) begin
    ram_line_r <= ram_line_nxt;
    wr_data_r  <= i_wr_data;
  end

  // Even and odd word macros
  for (genvar h = 0; h < HALVES; h++) begin : g_half
    for (genvar p = 0; p < PARITIES; p++) begin : g_parity
      pnp_ram_1p #(
          .DEPTH(LINES),
          .WIDTH(WBUF_WW)
      ) u_ram (
          .i_clk  (i_clk),
          .i_en   (ram_en_r[h][p]),
          .i_we   (ram_we_r[h][p]),
          .i_addr (ram_line_r[h][p]),
          .i_wdata(wr_data_r),
          .o_rdata(ram_rdata[h][p])
      );
    end
  end

  // Track reads
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      rd_valid_r <= '0;
    end else begin
      rd_valid_r <= {rd_valid_r[WBUF_RD_LAT-2:0], i_rd_valid};
    end
  end

  always_ff @(posedge i_clk) begin
    rd_half_r <= {rd_half_r[WBUF_RD_LAT-2:0], rd_half};
    rd_odd_r  <= {rd_odd_r[WBUF_RD_LAT-2:0], rd_word[0]};
  end

  // Return word a first and word a + 1 second
  always_comb begin
    if (rd_odd_r[WBUF_RD_LAT-1]) begin
      o_rd_data[0] = ram_rdata[rd_half_r[WBUF_RD_LAT-1]][1];
      o_rd_data[1] = ram_rdata[rd_half_r[WBUF_RD_LAT-1]][0];
    end else begin
      o_rd_data[0] = ram_rdata[rd_half_r[WBUF_RD_LAT-1]][0];
      o_rd_data[1] = ram_rdata[rd_half_r[WBUF_RD_LAT-1]][1];
    end
  end

  assign o_rd_valid = rd_valid_r[WBUF_RD_LAT-1];

  // Assertions
  if (WBUF_RD_LAT != 2) begin : g_latency_check
    $error("the RAM stage and the output register give a read latency of two");
  end

  if (HALF_WORDS > WBUF_HALF_WORDS || LINES != 2 ** LINE_AW) begin : g_words_check
    $error("a half holds a power of two words, at most WBUF_HALF_WORDS");
  end

  a_write_other_half :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      !(i_wr_valid && i_rd_valid && (wr_half == rd_half)));

endmodule
