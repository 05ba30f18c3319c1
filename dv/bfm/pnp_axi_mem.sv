// AXI4 slave memory model

module pnp_axi_mem #(
    parameter int unsigned DW  = 256,
    parameter int unsigned AW  = 40,
    parameter int unsigned IDW = 4
) (
    input  logic            i_clk,
    input  logic            i_rst_n,
    input  logic [ IDW-1:0] i_awid,
    input  logic [  AW-1:0] i_awaddr,
    input  logic [     7:0] i_awlen,
    input  logic [     2:0] i_awsize,
    input  logic [     1:0] i_awburst,
    input  logic            i_awvalid,
    output logic            o_awready,
    input  logic [  DW-1:0] i_wdata,
    input  logic [DW/8-1:0] i_wstrb,
    input  logic            i_wlast,
    input  logic            i_wvalid,
    output logic            o_wready,
    output logic [ IDW-1:0] o_bid,
    output logic [     1:0] o_bresp,
    output logic            o_bvalid,
    input  logic            i_bready,
    input  logic [ IDW-1:0] i_arid,
    input  logic [  AW-1:0] i_araddr,
    input  logic [     7:0] i_arlen,
    input  logic [     2:0] i_arsize,
    input  logic [     1:0] i_arburst,
    input  logic            i_arvalid,
    output logic            o_arready,
    output logic [ IDW-1:0] o_rid,
    output logic [  DW-1:0] o_rdata,
    output logic [     1:0] o_rresp,
    output logic            o_rlast,
    output logic            o_rvalid,
    input  logic            i_rready
);

  localparam int unsigned BYTES = DW / 8;
  localparam logic [1:0] RESP_OKAY = 2'b00;
  localparam logic [1:0] RESP_SLVERR = 2'b10;
  localparam logic [1:0] RESP_DECERR = 2'b11;
  localparam logic [1:0] BURST_INCR = 2'b01;

  typedef longint unsigned addr_t;

  typedef struct {
    logic [IDW-1:0] id;
    addr_t          addr;
    int unsigned    len;
    int unsigned    size;
    logic [1:0]     resp;
    longint         due;
    int unsigned    beat;
  } burst_t;

  typedef struct {
    logic [IDW-1:0] id;
    logic [1:0]     resp;
    longint         due;
  } wresp_t;

  typedef struct {
    addr_t lo;
    addr_t hi;
    bit    is_write;
    bit    decerr;
  } range_inj_t;

  typedef struct {
    bit     is_write;
    longint target;
    bit     decerr;
  } count_inj_t;

  // Settings and counters start from their declared values and survive reset
  /* verilator lint_off PROCASSINIT */

  // Contents and write counts
  byte unsigned mem[addr_t];
  int unsigned wcount[addr_t];
  int unsigned load_errors = 0;

  // Settings, kept across reset
  int rd_lat = 4;
  int wr_lat = 4;
  int ready_pct = 0;
  bit reorder = 1'b0;
  bit interleave = 1'b0;
  int unsigned rng = 32'h1234_5678;

  range_inj_t range_inj[$];
  count_inj_t count_inj[$];
  longint rd_seen = 0;
  longint wr_seen = 0;
  longint rd_beats = 0;
  longint wr_beats = 0;
  longint wr_bytes = 0;

  // Transactions in flight
  burst_t rd_q[$];
  burst_t aw_q[$];
  wresp_t b_q[$];
  byte unsigned wbuf_data[addr_t];
  int unsigned wbuf_strb[addr_t];
  int rd_cur;
  longint cycle = 0;
  /* verilator lint_on PROCASSINIT */

  // Handshake outputs, low whenever reset is asserted
  logic awready_r;
  logic wready_r;
  logic arready_r;
  logic bvalid_r;
  logic rvalid_r;

  assign o_awready = awready_r && i_rst_n;
  assign o_wready  = wready_r && i_rst_n;
  assign o_arready = arready_r && i_rst_n;
  assign o_bvalid  = bvalid_r && i_rst_n;
  assign o_rvalid  = rvalid_r && i_rst_n;

  // Random numbers
  function automatic int unsigned next_rand();
    rng = rng ^ (rng << 13);
    rng = rng ^ (rng >> 17);
    rng = rng ^ (rng << 5);
    return rng;
  endfunction

  function automatic bit hold_low();
    if (ready_pct <= 0) return 1'b0;
    return (next_rand() % 100) < ready_pct;
  endfunction

  // Memory access
  function automatic void write_byte(longint unsigned addr, byte unsigned data);
    mem[addr] = data;
  endfunction

  function automatic byte unsigned read_byte(longint unsigned addr);
    if (mem.exists(addr)) return mem[addr];
    return 8'h00;
  endfunction

  function automatic void load_hex(string file);
    int fd;
    int line_no;
    string line;
    addr_t addr;
    logic [DW-1:0] data;
    byte unsigned tag;
    fd = $fopen(file, "r");
    if (fd == 0) begin
      load_errors++;
      $error("pnp_axi_mem: cannot open %s", file);
      return;
    end
    line_no = 0;
    while (!$feof(
        fd
    )) begin
      line = "";
      void'($fgets(line, fd));
      line_no++;
      if (line.len() == 0 || line[0] == "#" || line[0] == "\n" || line[0] == " ") continue;
      if ($sscanf(line, "W %h %h", addr, data) != 2) begin
        load_errors++;
        $error("pnp_axi_mem: %s:%0d: cannot parse '%s'", file, line_no, line);
        continue;
      end
      if (addr % addr_t'(BYTES) != 0) begin
        load_errors++;
        $error("pnp_axi_mem: %s:%0d: address %h is not %0d-byte aligned", file, line_no, addr,
               BYTES);
        continue;
      end
      for (int b = 0; b < BYTES; b++) begin
        tag = data[b*8+:8];
        mem[addr+addr_t'(b)] = tag;
      end
    end
    $fclose(fd);
  endfunction

  // Settings
  function automatic void configure(int rd_lat_cfg, int wr_lat_cfg, int ready_pct_cfg,
                                    bit reorder_cfg, bit interleave_cfg, int seed);
    rd_lat = (rd_lat_cfg < 1) ? 1 : rd_lat_cfg;
    wr_lat = (wr_lat_cfg < 1) ? 1 : wr_lat_cfg;
    ready_pct = (ready_pct_cfg > 95) ? 95 : ready_pct_cfg;
    reorder = reorder_cfg;
    interleave = interleave_cfg;
    rng = (seed == 0) ? 32'h1234_5678 : seed;
  endfunction

  // Error injection
  function automatic void inject_range(longint unsigned lo, longint unsigned hi, bit is_write,
                                       bit decerr);
    range_inj_t entry;
    entry.lo = lo;
    entry.hi = hi;
    entry.is_write = is_write;
    entry.decerr = decerr;
    range_inj.push_back(entry);
  endfunction

  function automatic void inject_count(bit is_write, int n, bit decerr);
    count_inj_t entry;
    entry.is_write = is_write;
    entry.target   = (is_write ? wr_seen : rd_seen) + longint'(n);
    entry.decerr   = decerr;
    count_inj.push_back(entry);
  endfunction

  function automatic void clear_injections();
    range_inj.delete();
    count_inj.delete();
  endfunction

  // Write bookkeeping
  function automatic void clear_write_counts();
    wcount.delete();
  endfunction

  function automatic int unsigned write_count(longint unsigned addr);
    if (wcount.exists(addr)) return wcount[addr];
    return 0;
  endfunction

  function automatic longint bursts_seen(bit is_write);
    return is_write ? wr_seen : rd_seen;
  endfunction

  // Data beats handshaken, and bytes strobed on writes
  function automatic longint beats_seen(bit is_write);
    return is_write ? wr_beats : rd_beats;
  endfunction

  function automatic longint write_bytes_strobed();
    return wr_bytes;
  endfunction

  // Walk the written bytes in address order
  function automatic bit written_first(output longint unsigned addr);
    addr_t key;
    if (wcount.first(key) == 0) return 1'b0;
    addr = key;
    return 1'b1;
  endfunction

  function automatic bit written_next(inout longint unsigned addr);
    addr_t key;
    key = addr;
    if (wcount.next(key) == 0) return 1'b0;
    addr = key;
    return 1'b1;
  endfunction

  // Burst geometry
  function automatic addr_t beat_addr(burst_t burst, int unsigned beat);
    addr_t step;
    step = 64'd1 << burst.size;
    if (beat == 0) return burst.addr;
    return (burst.addr & ~(step - 1)) + addr_t'(beat) * step;
  endfunction

  function automatic addr_t burst_end(burst_t burst);
    addr_t step;
    step = 64'd1 << burst.size;
    return (burst.addr & ~(step - 1)) + (addr_t'(burst.len) + 1) * step;
  endfunction

  // Pick the response of a new burst
  function automatic logic [1:0] burst_resp(burst_t burst, bit is_write);
    logic [1:0] resp;
    longint seen;
    resp = RESP_OKAY;
    seen = is_write ? wr_seen : rd_seen;
    foreach (range_inj[i]) begin
      if (range_inj[i].is_write == is_write && burst.addr < range_inj[i].hi && burst_end(
              burst
          ) > range_inj[i].lo && resp == RESP_OKAY) begin
        resp = range_inj[i].decerr ? RESP_DECERR : RESP_SLVERR;
      end
    end
    for (int i = count_inj.size() - 1; i >= 0; i--) begin
      if (count_inj[i].is_write == is_write && count_inj[i].target == seen) begin
        if (resp == RESP_OKAY) resp = count_inj[i].decerr ? RESP_DECERR : RESP_SLVERR;
        count_inj.delete(i);
      end
    end
    return resp;
  endfunction

  // Oldest burst of its ID
  function automatic bit rd_head(int index);
    for (int i = 0; i < index; i++) begin
      if (rd_q[i].id == rd_q[index].id) return 1'b0;
    end
    return 1'b1;
  endfunction

  function automatic bit b_head(int index);
    for (int i = 0; i < index; i++) begin
      if (b_q[i].id == b_q[index].id) return 1'b0;
    end
    return 1'b1;
  endfunction

  // Choose the read burst of the next beat
  function automatic int pick_read();
    int cand[$];
    for (int i = 0; i < rd_q.size(); i++) begin
      if (!interleave && rd_q[i].beat != 0) return i;
    end
    for (int i = 0; i < rd_q.size(); i++) begin
      if (rd_q[i].due > cycle + 1) continue;
      if (!reorder && !interleave && i != 0) continue;
      if (!rd_head(i)) continue;
      if (!reorder && i != 0 && rd_q[i].beat == rd_q[i].len) continue;
      cand.push_back(i);
    end
    if (cand.size() == 0) return -1;
    return cand[next_rand()%cand.size()];
  endfunction

  function automatic int pick_bresp();
    int cand[$];
    for (int i = 0; i < b_q.size(); i++) begin
      if (b_q[i].due > cycle + 1) continue;
      if (!reorder && i != 0) continue;
      if (!b_head(i)) continue;
      cand.push_back(i);
    end
    if (cand.size() == 0) return -1;
    return cand[next_rand()%cand.size()];
  endfunction

  // Fill one read beat
  function automatic logic [DW-1:0] read_beat(burst_t burst);
    logic [DW-1:0] data;
    addr_t base;
    base = beat_addr(burst, burst.beat) & ~(addr_t'(BYTES) - 1);
    for (int b = 0; b < BYTES; b++) begin
      data[b*8+:8] = read_byte(base + addr_t'(b));
    end
    return data;
  endfunction

  // Stage one write beat, commit on the last
  function automatic void take_write_beat();
    addr_t  base;
    burst_t burst;
    wresp_t resp;
    burst = aw_q[0];
    base  = beat_addr(burst, burst.beat) & ~(addr_t'(BYTES) - 1);
    for (int b = 0; b < BYTES; b++) begin
      if (i_wstrb[b]) begin
        addr_t byte_addr;
        wr_bytes++;
        byte_addr = base + addr_t'(b);
        wbuf_data[byte_addr] = i_wdata[b*8+:8];
        wbuf_strb[byte_addr] = wbuf_strb.exists(byte_addr) ? wbuf_strb[byte_addr] + 1 : 1;
      end
    end
    if (i_wlast != (burst.beat == burst.len)) begin
      $error("pnp_axi_mem: WLAST %0b on beat %0d of a %0d-beat burst (AWID %0h, address %h)",
             i_wlast, burst.beat, burst.len + 1, burst.id, burst.addr);
    end
    if (burst.beat < burst.len) begin
      aw_q[0].beat++;
      return;
    end
    if (burst.resp == RESP_OKAY) begin
      foreach (wbuf_data[a]) begin
        mem[a] = wbuf_data[a];
        wcount[a] = (wcount.exists(a) ? wcount[a] : 0) + wbuf_strb[a];
      end
    end
    wbuf_data.delete();
    wbuf_strb.delete();
    resp.id   = burst.id;
    resp.resp = burst.resp;
    resp.due  = cycle + longint'(wr_lat);
    b_q.push_back(resp);
    void'(aw_q.pop_front());
  endfunction

  // Keep the transaction bookkeeping in blocking assignments, because later steps of one
  // clock edge read what earlier steps updated; only the outputs are nonblocking.
  /* verilator lint_off BLKSEQ */
  always @(posedge i_clk) begin
    burst_t burst;
    int index;
    cycle++;
    if (!i_rst_n) begin
      rd_q.delete();
      aw_q.delete();
      b_q.delete();
      wbuf_data.delete();
      wbuf_strb.delete();
      rd_cur <= -1;
      awready_r <= 1'b0;
      wready_r <= 1'b0;
      arready_r <= 1'b0;
      bvalid_r <= 1'b0;
      o_bid <= '0;
      o_bresp <= '0;
      rvalid_r <= 1'b0;
      o_rid <= '0;
      o_rdata <= '0;
      o_rresp <= '0;
      o_rlast <= 1'b0;
    end else begin
      // Accept addresses
      if (i_arvalid && o_arready && i_arburst != BURST_INCR) begin
        $error("pnp_axi_mem: AR burst type %0d, only INCR is modelled", i_arburst);
      end
      if (i_awvalid && o_awready && i_awburst != BURST_INCR) begin
        $error("pnp_axi_mem: AW burst type %0d, only INCR is modelled", i_awburst);
      end
      if (i_arvalid && o_arready) begin
        burst.id   = i_arid;
        burst.addr = addr_t'(i_araddr);
        burst.len  = 32'(i_arlen);
        burst.size = 32'(i_arsize);
        burst.beat = 0;
        burst.due  = cycle + longint'(rd_lat);
        rd_seen++;
        burst.resp = burst_resp(burst, 1'b0);
        rd_q.push_back(burst);
      end
      if (i_awvalid && o_awready) begin
        burst.id   = i_awid;
        burst.addr = addr_t'(i_awaddr);
        burst.len  = 32'(i_awlen);
        burst.size = 32'(i_awsize);
        burst.beat = 0;
        burst.due  = 0;
        wr_seen++;
        burst.resp = burst_resp(burst, 1'b1);
        aw_q.push_back(burst);
      end

      // Accept write data
      if (i_wvalid && o_wready) begin
        wr_beats++;
        if (aw_q.size() == 0) $error("pnp_axi_mem: W beat with no write address accepted");
        else take_write_beat();
      end

      // Retire handshaken responses
      if (o_rvalid && i_rready) begin
        rd_beats++;
        if (rd_q[rd_cur].beat == rd_q[rd_cur].len) rd_q.delete(rd_cur);
        else rd_q[rd_cur].beat++;
      end
      if (o_bvalid && i_bready) void'(b_q.pop_front());

      // Drive the ready outputs
      arready_r <= !hold_low();
      awready_r <= !hold_low();
      wready_r  <= (aw_q.size() != 0) && !hold_low();

      // Present the next read beat
      if (!(o_rvalid && !i_rready)) begin
        index = hold_low() ? -1 : pick_read();
        rvalid_r <= (index >= 0);
        rd_cur   <= index;
        if (index >= 0) begin
          o_rid   <= rd_q[index].id;
          o_rresp <= rd_q[index].resp;
          o_rlast <= (rd_q[index].beat == rd_q[index].len);
          o_rdata <= read_beat(rd_q[index]);
        end
      end

      // Present the next write response at the queue front
      if (!(o_bvalid && !i_bready)) begin
        index = hold_low() ? -1 : pick_bresp();
        bvalid_r <= (index >= 0);
        if (index > 0) begin
          wresp_t chosen;
          chosen = b_q[index];
          b_q.delete(index);
          b_q.push_front(chosen);
        end
        if (index >= 0) begin
          o_bid   <= b_q[0].id;
          o_bresp <= b_q[0].resp;
        end
      end
    end
  end
  /* verilator lint_on BLKSEQ */

endmodule
