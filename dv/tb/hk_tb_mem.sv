// ============================================================================
// hk_tb_mem.sv  AXI4 memory model with reordering and errors
// ============================================================================

module hk_tb_mem
  import hk_pkg::*;
  import hk_tb_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // ---- Write address and data -----------------------------------------------
    input  logic                 awvalid,
    output logic                 awready,
    input  logic  [         3:0] awid,
    input  addr_t                awaddr,
    input  logic  [         7:0] awlen,
    input  logic  [         2:0] awsize,
    input  logic  [         1:0] awburst,
    input  qos_t                 awqos,
    input  logic                 wvalid,
    output logic                 wready,
    input  beat_t                wdata,
    input  logic  [DATA_W/8-1:0] wstrb,
    input  logic                 wlast,
    input  logic                 wuser,
    output logic                 bvalid,
    input  logic                 bready,
    output logic  [         3:0] bid,
    output logic  [         1:0] bresp,

    // ---- Read address and data --------------------------------------------------
    input  logic        arvalid,
    output logic        arready,
    input  logic  [4:0] arid,
    input  addr_t       araddr,
    input  logic  [7:0] arlen,
    input  logic  [2:0] arsize,
    input  logic  [1:0] arburst,
    input  qos_t        arqos,
    output logic        rvalid,
    input  logic        rready,
    output logic  [4:0] rid,
    output beat_t       rdata,
    output logic  [1:0] rresp,
    output logic        rlast,
    output logic        ruser
);

  localparam logic [1:0] RESP_OKAY = 2'b00;
  localparam logic [1:0] RESP_SLVERR = 2'b10;
  localparam logic [2:0] SIZE_BEAT = 3'd5;
  localparam logic [1:0] BURST_INCR = 2'b01;

  typedef struct {
    int         seq;
    int         id;
    longint     line;
    line_data_t value;
    bit [1:0]   err;
    bit [1:0]   poison;
    int         due;
    int         sent;
  } rd_t;

  typedef struct {
    int     id;
    longint line;
  } aw_t;

  typedef struct {
    beat_t               data;
    logic [DATA_W/8-1:0] strb;
    bit                  last;
    bit                  user;
  } w_t;

  typedef struct {
    int id;
    int due;
  } b_t;

  hk_tb_rng   rng;
  line_data_t contents[longint];
  bit         poisoned[longint];
  rd_t        rd_q    [$];
  aw_t        aw_q    [$];
  w_t         w_q     [$];
  b_t         b_q     [$];
  int         rd_seq;
  int         r_seq;
  int         r_beat;

  initial rng = new(0, 2000);

  function automatic line_data_t read_line(longint line);
    if (contents.exists(line)) return contents[line];
    return mem_init_value(line);
  endfunction

  function automatic int latency();
    return mem_lat + rng.range(0, mem_jitter);
  endfunction

  function automatic int rd_index(int seq_value);
    foreach (rd_q[i]) if (rd_q[i].seq == seq_value) return i;
    return -1;
  endfunction

  // Oldest transfer of each ID only, so one ID stays in order
  function automatic int pick_read();
    bit seen[32];
    int candidates[$];
    foreach (seen[i]) seen[i] = 1'b0;
    foreach (rd_q[i]) begin
      if (!seen[rd_q[i].id] && rd_q[i].due <= cycle) candidates.push_back(i);
      seen[rd_q[i].id] = 1'b1;
    end
    if (candidates.size() == 0) return -1;
    return candidates[rng.range(0, candidates.size()-1)];
  endfunction

  function automatic int pick_write_resp();
    bit seen[16];
    int candidates[$];
    foreach (seen[i]) seen[i] = 1'b0;
    foreach (b_q[i]) begin
      if (!seen[b_q[i].id] && b_q[i].due <= cycle) candidates.push_back(i);
      seen[b_q[i].id] = 1'b1;
    end
    if (candidates.size() == 0) return -1;
    return candidates[rng.range(0, candidates.size()-1)];
  endfunction

  task automatic clear();
    contents.delete();
    poisoned.delete();
    rd_q.delete();
    aw_q.delete();
    w_q.delete();
    b_q.delete();
    rd_seq = 0;
    r_seq  = -1;
    r_beat = 0;
    rng    = new(seed, 2000);
  endtask

  // ---- Write completion ----------------------------------------------------------
  task automatic complete_writes();
    aw_t        aw;
    line_data_t value;
    bit         poison;
    while (aw_q.size() > 0 && w_q.size() >= BEATS) begin
      aw = aw_q.pop_front();
      for (int b = 0; b < BEATS; b++) begin
        w_t w;
        w = w_q.pop_front();
        if (w.last != (b == BEATS - 1))
          tb_error($sformatf("memory: WLAST %0d on beat %0d of line %0h", w.last, b, aw.line));
        if (w.strb != '1)
          tb_error($sformatf("memory: partial WSTRB on line %0h beat %0d", aw.line, b));
        if (b == 0) poison = w.user;
        else if (w.user != poison)
          tb_error($sformatf("memory: WUSER differs between beats of line %0h", aw.line));
        value[b*DATA_W+:DATA_W] = w.data;
      end
      contents[aw.line] = value;
      poisoned[aw.line] = poison;
      if (model_on) model_add(hkm_mem_write(cycle, aw.line, value, int'(poison)));
      b_q.push_back('{id: aw.id, due: cycle + latency()});
    end
  endtask

  always @(posedge clk) begin
    if (!rst_n) begin
      clear();
      awready <= 1'b0;
      wready  <= 1'b0;
      arready <= 1'b0;
      bvalid  <= 1'b0;
      rvalid  <= 1'b0;
      bid     <= '0;
      bresp   <= '0;
      rid     <= '0;
      rdata   <= '0;
      rresp   <= '0;
      rlast   <= 1'b0;
      ruser   <= 1'b0;
    end else begin
      // ---- Read address ----
      if (arvalid && arready) begin
        rd_t r;
        int  kind;
        last_progress = cycle;
        if (model_on) model_add(hkm_mem_qos(cycle, 0, longint'(araddr >> LINE_OFS_W), int'(arqos)));
        if (arlen != 8'(BEATS - 1) || arsize != SIZE_BEAT || arburst != BURST_INCR || araddr[LINE_OFS_W-1:0] != '0)
          tb_error($sformatf(
                   "memory: read burst addr %0h len %0d size %0d burst %0d",
                   araddr,
                   arlen,
                   arsize,
                   arburst
                   ));
        foreach (rd_q[i])
        if (rd_q[i].id == int'(arid))
          tb_error($sformatf("memory: read ID %0d reused while outstanding", arid));
        r.seq    = rd_seq++;
        r.id     = int'(arid);
        r.line   = longint'(addr_line(araddr));
        r.value  = read_line(r.line);
        kind     = mem_err_line.exists(r.line) ? mem_err_line[r.line] : 0;
        r.err    = '0;
        r.poison = (poisoned.exists(r.line) && poisoned[r.line]) ? 2'b11 : 2'b00;
        if ((kind & MEM_ERR_SLVERR) != 0 || rng.pct(mem_err_pct)) r.err = 2'(rng.range(1, 3));
        if ((kind & MEM_ERR_POISON) != 0 || rng.pct(mem_poison_pct))
          r.poison |= 2'(rng.range(1, 3));
        r.due  = cycle + latency();
        r.sent = 0;
        rd_q.push_back(r);
        if (verbose >= 3) $display("%8d mem AR id %0d line %0h", cycle, arid, r.line);
      end

      // ---- Read data ----
      if (rvalid && rready) begin
        int index;
        last_progress = cycle;
        if (meas_on) meas_rbusy++;
        index = rd_index(r_seq);
        if (verbose >= 3)
          $display(
              "%8d mem R  id %0d line %0h beat %0d d %h",
              cycle,
              rid,
              rd_q[index].line,
              rd_q[index].sent,
              rdata
          );
        rd_q[index].sent++;
        if (rd_q[index].sent == BEATS) begin
          if (model_on)
            model_add(hkm_mem_read(
                      cycle,
                      rd_q[index].line,
                      rd_q[index].value,
                      int'(rd_q[index].err != 0 || rd_q[index].poison != 0)
                      ));
          rd_q.delete(index);
          r_seq = -1;
        end
      end
      if (!rvalid || rready) begin
        int index;
        index = -1;
        if (!rng.pct(mem_r_gap_pct)) begin
          if (r_seq >= 0 && !mem_interleave) index = rd_index(r_seq);
          else index = pick_read();
        end
        if (index >= 0) begin
          r_seq  = rd_q[index].seq;
          r_beat = rd_q[index].sent;
          rvalid <= 1'b1;
          rid    <= 5'(rd_q[index].id);
          rdata  <= rd_q[index].value[r_beat*DATA_W+:DATA_W];
          rresp  <= rd_q[index].err[r_beat] ? RESP_SLVERR : RESP_OKAY;
          ruser  <= rd_q[index].poison[r_beat];
          rlast  <= r_beat == BEATS - 1;
        end else begin
          rvalid <= 1'b0;
        end
      end

      // ---- Write address and data ----
      if (awvalid && awready) begin
        last_progress = cycle;
        if (model_on) model_add(hkm_mem_qos(cycle, 1, longint'(awaddr >> LINE_OFS_W), int'(awqos)));
        if (meas_on) meas_aw++;
        if (awlen != 8'(BEATS - 1) || awsize != SIZE_BEAT || awburst != BURST_INCR || awaddr[LINE_OFS_W-1:0] != '0)
          tb_error($sformatf(
                   "memory: write burst addr %0h len %0d size %0d burst %0d",
                   awaddr,
                   awlen,
                   awsize,
                   awburst
                   ));
        foreach (aw_q[i])
        if (aw_q[i].id == int'(awid))
          tb_error($sformatf("memory: write ID %0d reused while outstanding", awid));
        foreach (b_q[i])
        if (b_q[i].id == int'(awid))
          tb_error($sformatf("memory: write ID %0d reused while outstanding", awid));
        if (bvalid && !bready && bid == awid)
          tb_error($sformatf("memory: write ID %0d reused while outstanding", awid));
        aw_q.push_back('{id: int'(awid), line: longint'(addr_line(awaddr))});
        if (verbose >= 3) $display("%8d mem AW id %0d line %0h", cycle, awid, addr_line(awaddr));
      end
      if (wvalid && wready) begin
        last_progress = cycle;
        w_q.push_back('{data: wdata, strb: wstrb, last: wlast, user: wuser});
        if (verbose >= 3) $display("%8d mem W  last %0d d %h", cycle, wlast, wdata);
      end
      complete_writes();

      // ---- Write response ----
      if (bvalid && bready) begin
        last_progress = cycle;
        if (verbose >= 3) $display("%8d mem B  id %0d", cycle, bid);
      end
      if (!bvalid || bready) begin
        int index;
        index = rng.pct(mem_b_gap_pct) ? -1 : pick_write_resp();
        if (index >= 0) begin
          bvalid <= 1'b1;
          bid    <= 4'(b_q[index].id);
          bresp  <= rng.pct(mem_bresp_err_pct) ? RESP_SLVERR : RESP_OKAY;
          b_q.delete(index);
        end else begin
          bvalid <= 1'b0;
        end
      end

      // ---- Ready backpressure ----
      arready <= rng.pct(mem_ar_pct);
      awready <= rng.pct(mem_aw_pct);
      wready  <= rng.pct(mem_w_pct);
    end
    mem_pending = rd_q.size() + aw_q.size() + w_q.size() + b_q.size() + (rvalid ? 1 : 0) + (bvalid ? 1 : 0);
  end

endmodule
