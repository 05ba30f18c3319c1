// Single-port RAM wrapper

module pnp_ram_1p #(
    parameter int unsigned DEPTH = 256,
    parameter int unsigned WIDTH = 128,
    localparam int unsigned AW = $clog2(DEPTH)
) (
    input logic i_clk,
    input logic i_en,
    input logic i_we,
    input logic [AW-1:0] i_addr,
    input logic [WIDTH-1:0] i_wdata,
    output logic [WIDTH-1:0] o_rdata
);

`ifdef PNP_ASAP7_MACROS
  // Arrays above this size go to macros
  localparam int unsigned MACRO_MIN_BITS = 4096;
  localparam bit MAPPED = DEPTH * WIDTH > MACRO_MIN_BITS;

  // Single-port macro kinds
  localparam int unsigned KIND_256X128 = 0;
  localparam int unsigned KIND_256X256 = 1;
  localparam int unsigned KIND_64X256 = 2;
  localparam int unsigned KIND_256X64 = 3;
  localparam int unsigned KINDS = 4;

  function automatic int unsigned kind_depth(input int unsigned kind);
    case (kind)
      KIND_64X256: return 64;
      default: return 256;
    endcase
  endfunction

  function automatic int unsigned kind_width(input int unsigned kind);
    case (kind)
      KIND_256X128: return 128;
      KIND_256X64: return 64;
      default: return 256;
    endcase
  endfunction

  // Liberty area in units of 0.001 square micron
  function automatic longint unsigned kind_area(input int unsigned kind);
    case (kind)
      KIND_256X128: return 1375941;
      KIND_256X256: return 2751883;
      KIND_64X256: return 1517411;
      default: return 687971;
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

    logic [MACRO_AW-1:0] macro_addr;
    logic [ROWS-1:0] row_en;
    logic [TILED_WIDTH-1:0] wdata_tiled;
    // Padding columns of the last macro are written as zero and never read
    /* verilator lint_off UNUSEDSIGNAL */
    logic [ROWS-1:0][TILED_WIDTH-1:0] rdata_tiled;
    /* verilator lint_on UNUSEDSIGNAL */

    assign wdata_tiled = TILED_WIDTH'(i_wdata);

    if (ROWS > 1) begin : g_rows
      localparam int unsigned ROW_W = $clog2(ROWS);

      logic [ROW_W-1:0] row;
      logic [ROW_W-1:0] read_row_r;

      // Split the address
      assign macro_addr = i_addr[MACRO_AW-1:0];
      assign row = i_addr[AW-1:MACRO_AW];

      // Enable one macro row
      always_comb begin
        row_en = '0;
        row_en[row] = i_en;
      end

      // Hold the read row
      always_ff @(posedge i_clk) begin
        if (i_en && !i_we) begin
          read_row_r <= row;
        end
      end

      assign o_rdata = rdata_tiled[read_row_r][WIDTH-1:0];

      // Check known commands
      assert property (@(posedge i_clk) i_en |-> !$isunknown({i_we, row}))
      else $error("pnp_ram_1p: unknown command at an enabled macro row");
    end else begin : g_one_row
      assign macro_addr = MACRO_AW'(i_addr);
      assign row_en = i_en;
      assign o_rdata = rdata_tiled[0][WIDTH-1:0];
    end

    // Tile in depth and width
    for (genvar r = 0; r < ROWS; r++) begin : g_row
      for (genvar c = 0; c < COLS; c++) begin : g_col
        if (KIND == KIND_256X128) begin : g_256x128
          fakeram_256x128 u_macro (
              .clk    (i_clk),
              .ce_in  (row_en[r]),
              .we_in  (i_we),
              .addr_in(macro_addr),
              .wd_in  (wdata_tiled[c*MACRO_WIDTH+:MACRO_WIDTH]),
              .rd_out (rdata_tiled[r][c*MACRO_WIDTH+:MACRO_WIDTH])
          );
        end else if (KIND == KIND_256X256) begin : g_256x256
          fakeram7_256x256 u_macro (
              .clk    (i_clk),
              .ce_in  (row_en[r]),
              .we_in  (i_we),
              .addr_in(macro_addr),
              .wd_in  (wdata_tiled[c*MACRO_WIDTH+:MACRO_WIDTH]),
              .rd_out (rdata_tiled[r][c*MACRO_WIDTH+:MACRO_WIDTH])
          );
        end else if (KIND == KIND_64X256) begin : g_64x256
          fakeram7_64x256 u_macro (
              .clk    (i_clk),
              .ce_in  (row_en[r]),
              .we_in  (i_we),
              .addr_in(macro_addr),
              .wd_in  (wdata_tiled[c*MACRO_WIDTH+:MACRO_WIDTH]),
              .rd_out (rdata_tiled[r][c*MACRO_WIDTH+:MACRO_WIDTH])
          );
        end else begin : g_256x64
          fakeram_256x64 u_macro (
              .clk    (i_clk),
              .ce_in  (row_en[r]),
              .we_in  (i_we),
              .addr_in(macro_addr),
              .wd_in  (wdata_tiled[c*MACRO_WIDTH+:MACRO_WIDTH]),
              .rd_out (rdata_tiled[r][c*MACRO_WIDTH+:MACRO_WIDTH])
          );
        end
      end
    end

    // Check one row enabled
    assert property (@(posedge i_clk) $onehot0(row_en))
    else $error("pnp_ram_1p: more than one macro row enabled");
`endif
  end else begin : g_model
    // Behavioural model
    logic [WIDTH-1:0] mem_r[DEPTH];

    always_ff @(posedge i_clk) begin
      if (i_en) begin
        if (i_we) begin
          mem_r[i_addr] <= i_wdata;
        end else begin
          o_rdata <= mem_r[i_addr];
        end
      end
    end
  end

endmodule
