// One-read one-write RAM wrapper

module pnp_ram_2p #(
    parameter int unsigned DEPTH = 64,
    parameter int unsigned WIDTH = 128,
    localparam int unsigned AW = $clog2(DEPTH)
) (
    input logic i_clk,
    input logic i_re,
    input logic [AW-1:0] i_raddr,
    output logic [WIDTH-1:0] o_rdata,
    input logic i_we,
    input logic [AW-1:0] i_waddr,
    input logic [WIDTH-1:0] i_wdata
);

`ifdef PNP_ASAP7_MACROS
  // Arrays above this size go to macros
  localparam int unsigned MACRO_MIN_BITS = 4096;
  localparam bit MAPPED = DEPTH * WIDTH > MACRO_MIN_BITS;

  // Two-port macro kinds
  localparam int unsigned KIND_64X64 = 0;
  localparam int unsigned KIND_128X64 = 1;
  localparam int unsigned KINDS = 2;

  function automatic int unsigned kind_depth(input int unsigned kind);
    case (kind)
      KIND_128X64: return 128;
      default: return 64;
    endcase
  endfunction

  function automatic int unsigned kind_width(input int unsigned kind);
    case (kind)
      default: return 64;
    endcase
  endfunction

  // Liberty area in units of 0.001 square micron
  function automatic longint unsigned kind_area(input int unsigned kind);
    case (kind)
      KIND_64X64: return 229324;
      default: return 275188;
    endcase
  endfunction

  function automatic int unsigned kind_count(input int unsigned kind);
    return ((DEPTH + kind_depth(kind) - 1) / kind_depth(kind)) *
        ((WIDTH + kind_width(kind) - 1) / kind_width(kind));
  endfunction

  // Pick the kind of least tiled area, then of fewest macros
  function automatic int unsigned best_kind();
    int unsigned best;
    longint unsigned best_area;
    longint unsigned area;
    best = 0;
    best_area = kind_area(0) * kind_count(0);
    for (int unsigned kind = 1; kind < KINDS; kind++) begin
      area = kind_area(kind) * kind_count(kind);
      if (area < best_area || (area == best_area && kind_count(kind) < kind_count(best))) begin
        best = kind;
        best_area = area;
      end
    end
    return best;
  endfunction
`else
  localparam bit MAPPED = 1'b0;
`endif

  if (MAPPED) begin : g_macro
`ifdef PNP_ASAP7_MACROS
    localparam int unsigned KIND = best_kind();
    localparam int unsigned MACRO_DEPTH = kind_depth(KIND);
    localparam int unsigned MACRO_WIDTH = kind_width(KIND);
    localparam int unsigned MACRO_AW = $clog2(MACRO_DEPTH);
    localparam int unsigned ROWS = (DEPTH + MACRO_DEPTH - 1) / MACRO_DEPTH;
    localparam int unsigned COLS = (WIDTH + MACRO_WIDTH - 1) / MACRO_WIDTH;
    localparam int unsigned TILED_WIDTH = COLS * MACRO_WIDTH;

    logic [MACRO_AW-1:0] macro_raddr;
    logic [MACRO_AW-1:0] macro_waddr;
    logic [ROWS-1:0] row_re;
    logic [ROWS-1:0] row_we;
    logic [TILED_WIDTH-1:0] wdata_tiled;
    // Padding columns of the last macro are written as zero and never read
    /* verilator lint_off UNUSEDSIGNAL */
    logic [ROWS-1:0][TILED_WIDTH-1:0] rdata_tiled;
    /* verilator lint_on UNUSEDSIGNAL */

    assign wdata_tiled = TILED_WIDTH'(i_wdata);

    if (ROWS > 1) begin : g_rows
      localparam int unsigned ROW_W = $clog2(ROWS);

      logic [ROW_W-1:0] read_row;
      logic [ROW_W-1:0] write_row;
      logic [ROW_W-1:0] read_row_r;

      // Split the addresses
      assign macro_raddr = i_raddr[MACRO_AW-1:0];
      assign macro_waddr = i_waddr[MACRO_AW-1:0];
      assign read_row = i_raddr[AW-1:MACRO_AW];
      assign write_row = i_waddr[AW-1:MACRO_AW];

      // Enable macro rows per port
      always_comb begin
        row_re = '0;
        row_we = '0;
        row_re[read_row] = i_re;
        row_we[write_row] = i_we;
      end

      // Hold the read row
      always_ff @(posedge i_clk) begin
        if (i_re) begin
          read_row_r <= read_row;
        end
      end

      assign o_rdata = rdata_tiled[read_row_r][WIDTH-1:0];

      // Check known rows
      assert property (@(posedge i_clk) i_re |-> !$isunknown(read_row))
      else $error("pnp_ram_2p: unknown read row");
      assert property (@(posedge i_clk) i_we |-> !$isunknown(write_row))
      else $error("pnp_ram_2p: unknown write row");
    end else begin : g_one_row
      assign macro_raddr = MACRO_AW'(i_raddr);
      assign macro_waddr = MACRO_AW'(i_waddr);
      assign row_re = i_re;
      assign row_we = i_we;
      assign o_rdata = rdata_tiled[0][WIDTH-1:0];
    end

    // Tile in depth and width
    for (genvar r = 0; r < ROWS; r++) begin : g_row
      for (genvar c = 0; c < COLS; c++) begin : g_col
        if (KIND == KIND_128X64) begin : g_128x64
          fakeregfile_128x64 u_macro (
              .rclk     (i_clk),
              .ren_in   (row_re[r]),
              .raddr_in (macro_raddr),
              .rdata_out(rdata_tiled[r][c*MACRO_WIDTH+:MACRO_WIDTH]),
              .wclk     (i_clk),
              .wen_in   (row_we[r]),
              .waddr_in (macro_waddr),
              .wdata_in (wdata_tiled[c*MACRO_WIDTH+:MACRO_WIDTH]),
              .wmask_in ({MACRO_WIDTH{1'b1}})
          );
        end else begin : g_64x64
          fakeregfile_64x64 u_macro (
              .rclk     (i_clk),
              .ren_in   (row_re[r]),
              .raddr_in (macro_raddr),
              .rdata_out(rdata_tiled[r][c*MACRO_WIDTH+:MACRO_WIDTH]),
              .wclk     (i_clk),
              .wen_in   (row_we[r]),
              .waddr_in (macro_waddr),
              .wdata_in (wdata_tiled[c*MACRO_WIDTH+:MACRO_WIDTH]),
              .wmask_in ({MACRO_WIDTH{1'b1}})
          );
        end
      end
    end

    // Check one row per port
    assert property (@(posedge i_clk) $onehot0(row_re) && $onehot0(row_we))
    else $error("pnp_ram_2p: more than one macro row enabled on a port");
`endif
  end else begin : g_model
    // Behavioural model: a read of the address being written returns the old word
    logic [WIDTH-1:0] mem_r[DEPTH];

    always_ff @(posedge i_clk) begin
      if (i_we) begin
        mem_r[i_waddr] <= i_wdata;
      end
      if (i_re) begin
        o_rdata <= mem_r[i_raddr];
      end
    end
  end

endmodule
