// ============================================================================
// hk_tb_io.sv  AXI4 master for the I/O slave port
// ============================================================================

module hk_tb_io
  import hk_pkg::*;
  import hk_tb_pkg::*;
#(
    parameter int ID_W = 8
)(
    input logic clk,
    input logic rst_n,

    // ---- Write address and data -----------------------------------------------
    output logic                 awvalid,
    input  logic                 awready,
    output logic  [    ID_W-1:0] awid,
    output addr_t                awaddr,
    output logic  [         7:0] awlen,
    output logic  [         2:0] awsize,
    output logic  [         1:0] awburst,
    output logic                 awlock,
    output logic  [         3:0] awcache,
    output logic  [         2:0] awprot,
    output qos_t                 awqos,
    output stash_req_t           awuser,
    output logic                 wvalid,
    input  logic                 wready,
    output beat_t                wdata,
    output logic  [DATA_W/8-1:0] wstrb,
    output logic                 wlast,
    input  logic                 bvalid,
    output logic                 bready,
    input  logic  [    ID_W-1:0] bid,
    input  logic  [         1:0] bresp,

    // ---- Read address and data --------------------------------------------------
    output logic                 arvalid,
    input  logic                 arready,
    output logic  [    ID_W-1:0] arid,
    output addr_t                araddr,
    output logic  [         7:0] arlen,
    output logic  [         2:0] arsize,
    output logic  [         1:0] arburst,
    output logic                 arlock,
    output logic  [         3:0] arcache,
    output logic  [         2:0] arprot,
    output qos_t                 arqos,
    input  logic                 rvalid,
    output logic                 rready,
    input  logic  [    ID_W-1:0] rid,
    input  beat_t                rdata,
    input  logic  [         1:0] rresp,
    input  logic                 rlast
);

  import "DPI-C" function int hkm_io_ar(
    input int cycle,
    input int id,
    input longint addr,
    input int len,
    input int size,
    input int burst,
    input int lock,
    input int qos
  );
  import "DPI-C" function int hkm_io_aw(
    input int cycle,
    input int id,
    input longint addr,
    input int len,
    input int size,
    input int burst,
    input int lock,
    input int stash_valid,
    input int stash_target,
    input int qos
  );
  import "DPI-C" function int hkm_io_w(
    input int cycle,
    input bit [255:0] data,
    input bit [31:0] strb,
    input int last
  );
  import "DPI-C" function int hkm_io_r(
    input int cycle,
    input int id,
    input bit [255:0] data,
    input int resp,
    input int last
  );
  import "DPI-C" function int hkm_io_b(
    input int cycle,
    input int id,
    input int resp
  );

  localparam int BUS_BYTES = DATA_W / 8;
  localparam int LINE_BYTES = 64;
  localparam logic [1:0] BURST_FIXED = 2'd0;
  localparam logic [1:0] BURST_INCR = 2'd1;
  localparam logic [1:0] BURST_WRAP = 2'd2;
  localparam logic [1:0] RESP_OKAY = 2'd0;
  localparam logic [1:0] RESP_SLVERR = 2'd2;

  // Strobe patterns of a write
  localparam int STRB_ALL = 0;
  localparam int STRB_RANDOM = 1;
  localparam int STRB_SPARSE = 2;

  typedef struct {
    int     seq;
    bit     write;
    int     id;
    longint addr;
    int     len;
    int     size;
    int     burst;
    bit     lock;
    int     strb_mode;
    int     stash;
    qos_t   qos;
  } io_cmd_t;

  typedef struct {
    int  seq;
    int  beat;
    int  len;
    int  id;
    int  start;
    int  worst;
  } io_out_t;

  typedef struct {
    int    seq;
    longint addr;
    int    beat;
    int    len;
    int    size;
    int    burst;
    int    strb_mode;
  } io_w_t;

  // ---- Knobs -------------------------------------------------------------------
  // Set by the tests before start(); declaration values are the defaults.
  bit         random_io = 1'b0;
  int         issue_pm = 100;
  int         write_pct = 50;
  int         full_pct = 30;
  int         cross_pct = 0;
  int         lock_pct = 0;
  int         num_ids = 4;
  int         max_reads = 24;
  int         max_writes = 24;
  int         rready_pct = 100;
  int         bready_pct = 100;
  int         valid_gap_pct = 0;
  bit         r_stall = 1'b0;
  longint     lines[$];

  // AxQOS of the operations pushed from now on, or a random value per
  // operation with random_qos set
  qos_t       op_qos = '0;
  bit         random_qos = 1'b0;

  // ---- State -------------------------------------------------------------------
  hk_tb_rng   rng;
  io_cmd_t    ar_q[$];
  io_cmd_t    aw_q[$];
  io_w_t      w_q[$];
  io_out_t    rd_out[$];
  io_out_t    wr_out[$];
  longint     wr_line[$];
  int         wr_line_id[$];
  int         next_seq = 0;

  // Results by sequence number
  int         resp_of[int];
  int         done_at[int];
  line_data_t rdata_of[int];

  // Statistics
  int         reads_done = 0;
  int         writes_done = 0;
  int         r_beats = 0;
  int         b_count = 0;
  int         slverr_count = 0;
  int         max_latency = 0;
  int         rd_outstanding_max = 0;
  int         r_burst_id = -1;


  initial rng = new(1, 3000);

  function automatic void clear();
    ar_q.delete();
    aw_q.delete();
    w_q.delete();
    rd_out.delete();
    wr_out.delete();
    wr_line.delete();
    wr_line_id.delete();
    r_burst_id = -1;
    rng = new(seed, 3000);
  endfunction

  function automatic bit busy();
    return ar_q.size() + aw_q.size() + w_q.size() + rd_out.size() + wr_out.size() != 0;
  endfunction

  function automatic int outstanding_reads();
    return rd_out.size();
  endfunction

  // ---- Commands ------------------------------------------------------------------
  function automatic int push(bit write, int id, longint addr, int len, int size, int burst,
                              bit lock, int strb_mode);
    return push_stash(write, id, addr, len, size, burst, lock, strb_mode, -1);
  endfunction

  // target names the agent a write asks to stash into, or is -1 for none
  function automatic int push_stash(bit write, int id, longint addr, int len, int size, int burst,
                                    bit lock, int strb_mode, int target);
    io_cmd_t c;
    c.seq       = next_seq++;
    c.write     = write;
    c.id        = id;
    c.addr      = addr;
    c.len       = len;
    c.size      = size;
    c.burst     = burst;
    c.lock      = lock;
    c.strb_mode = strb_mode;
    c.stash     = write ? target : -1;
    c.qos       = random_qos ? qos_t'(rng.range(0, NUM_QOS - 1)) : op_qos;
    if (write) begin
      aw_q.push_back(c);
      wr_line.push_back(addr >> 6);
      wr_line_id.push_back(id);
    end else begin
      ar_q.push_back(c);
    end
    return c.seq;
  endfunction

  // Whole-line operations, two 32-byte beats
  function automatic int read_line(int id, longint line);
    return push(1'b0, id, line << 6, 1, 5, int'(BURST_INCR), 1'b0, STRB_ALL);
  endfunction

  function automatic int write_line(int id, longint line);
    return push(1'b1, id, line << 6, 1, 5, int'(BURST_INCR), 1'b0, STRB_ALL);
  endfunction

  // Whole-line operations with their own AxQOS
  function automatic int read_line_qos(int id, longint line, int qos);
    qos_t saved;
    int   seq_value;
    saved     = op_qos;
    op_qos    = qos_t'(qos);
    seq_value = read_line(id, line);
    op_qos    = saved;
    return seq_value;
  endfunction

  function automatic int write_line_qos(int id, longint line, int qos);
    qos_t saved;
    int   seq_value;
    saved     = op_qos;
    op_qos    = qos_t'(qos);
    seq_value = write_line(id, line);
    op_qos    = saved;
    return seq_value;
  endfunction

  function automatic int write_part(int id, longint line, int offset, int bytes);
    return write_part_stash(id, line, offset, bytes, -1);
  endfunction

  function automatic int write_line_stash(int id, longint line, int target);
    return push_stash(1'b1, id, line << 6, 1, 5, int'(BURST_INCR), 1'b0, STRB_ALL, target);
  endfunction

  function automatic int write_part_stash(int id, longint line, int offset, int bytes, int target);
    int size;
    size = 0;
    while ((2 << size) <= bytes && size < 5 && offset % (2 << size) == 0) size++;
    return push_stash(1'b1, id, (line << 6) + offset, bytes / (1 << size) - 1, size,
                      int'(BURST_INCR), 1'b0, STRB_ALL, target);
  endfunction

  function automatic bit done(int seq_value);
    return done_at.exists(seq_value);
  endfunction

  // ---- Random bursts -------------------------------------------------------------
  // Two outstanding writes with different IDs never share a line, because
  // their order is free and carries no evidence the model could use.
  function automatic bit write_line_free(longint line, int id);
    foreach (wr_line[i]) if (wr_line[i] == line && wr_line_id[i] != id) return 1'b0;
    return 1'b1;
  endfunction

  function automatic void random_burst(bit write, int id, longint line, output longint addr,
                                       output int len, output int size, output int burst);
    int bytes;
    int offset;
    int room;
    int kind;
    if (write && rng.pct(full_pct)) begin
      addr  = line << 6;
      len   = 1;
      size  = 5;
      burst = int'(BURST_INCR);
      return;
    end
    size  = rng.range(0, 5);
    bytes = 1 << size;
    kind  = rng.range(0, 9);
    if (rng.pct(cross_pct)) begin
      // Bursts the slave must refuse
      size = rng.range(0, 5);
      bytes = 1 << size;
      case (rng.range(0, 4))
        0: begin
          size   = rng.range(3, 5);
          bytes  = 1 << size;
          offset = LINE_BYTES - bytes * rng.range(1, 2);
          len    = (LINE_BYTES - offset) / bytes + rng.range(0, 3);
          burst  = int'(BURST_INCR);
        end
        1: begin
          offset = 0;
          len    = rng.range(16, 40);
          burst  = int'(BURST_FIXED);
        end
        2: begin
          size   = rng.range(1, 4);
          bytes  = 1 << size;
          offset = bytes / 2;
          len    = 1;
          burst  = int'(BURST_WRAP);
        end
        3: begin
          size   = rng.range(0, 3);
          offset = 0;
          len    = 2;
          burst  = int'(BURST_WRAP);
        end
        default: begin
          // Another slice's line
          offset = 0;
          len    = 1;
          size   = 5;
          burst  = int'(BURST_INCR);
          line   = line ^ 64'h1;
        end
      endcase
      addr = (line << 6) + offset;
      return;
    end
    if (kind < 2 && size < 5) begin
      // WRAP of 2, 4, 8 or 16 beats inside the line
      len = (2 << rng.range(0, 3)) - 1;
      while ((len + 1) * bytes > LINE_BYTES) len = (len + 1) / 2 - 1;
      if (len < 1) len = 1;
      offset = rng.range(0, LINE_BYTES / bytes - 1) * bytes;
      addr   = (line << 6) + offset;
      burst  = int'(BURST_WRAP);
    end else if (kind < 4) begin
      offset = rng.range(0, LINE_BYTES - bytes);
      addr   = (line << 6) + offset;
      len    = rng.range(0, 7);
      burst  = int'(BURST_FIXED);
    end else begin
      offset = rng.range(0, LINE_BYTES - 1);
      room   = (LINE_BYTES - (offset & ~(bytes - 1))) / bytes;
      addr   = (line << 6) + offset;
      len    = rng.range(0, room - 1);
      burst  = int'(BURST_INCR);
    end
  endfunction

  function automatic void random_step();
    bit     write;
    int     id;
    longint line;
    longint addr;
    int     len;
    int     size;
    int     burst;
    if (!rng.pm(issue_pm) || lines.size() == 0) return;
    write = rng.pct(write_pct);
    if (write ? wr_out.size() + aw_q.size() >= max_writes : rd_out.size() + ar_q.size() >= max_reads)
      return;
    id   = rng.range(0, num_ids - 1);
    line = lines[rng.range(0, lines.size() - 1)];
    if (write && !write_line_free(line, id)) return;
    random_burst(write, id, line, addr, len, size, burst);
    void'(push_stash(write, id, addr, len, size, burst, rng.pct(lock_pct),
                     rng.pct(30) ? STRB_ALL : (rng.pct(50) ? STRB_RANDOM : STRB_SPARSE),
                     write && rng.pct(stash_pct) ? rng.range(0, NUM_AGENTS - 1) : -1));
  endfunction

  // ---- Write beats -----------------------------------------------------------------
  function automatic bit [BUS_BYTES-1:0] active_lanes(io_w_t w);
    longint a;
    int     bytes;
    int     lo;
    int     hi;
    bit [BUS_BYTES-1:0] lanes;
    bytes = 1 << w.size;
    if (w.burst == int'(BURST_FIXED) || w.beat == 0) a = w.addr;
    else if (w.burst == int'(BURST_WRAP)) begin
      longint total;
      longint base;
      total = longint'(bytes) * longint'(w.len + 1);
      base  = w.addr & ~(total - 1);
      a     = base + (((w.addr & ~longint'(bytes - 1)) - base + longint'(w.beat * bytes)) % total);
    end else a = (w.addr & ~longint'(bytes - 1)) + longint'(w.beat * bytes);
    lo = int'(a % BUS_BYTES);
    hi = int'((a & ~longint'(bytes - 1)) % BUS_BYTES) + bytes - 1;
    lanes = '0;
    for (int l = 0; l < BUS_BYTES; l++) if (l >= lo && l <= hi) lanes[l] = 1'b1;
    return lanes;
  endfunction

  function automatic bit [BUS_BYTES-1:0] pick_strobes(io_w_t w);
    bit [BUS_BYTES-1:0] lanes;
    bit [BUS_BYTES-1:0] s;
    lanes = active_lanes(w);
    if (w.strb_mode == STRB_ALL) return lanes;
    s = '0;
    for (int l = 0; l < BUS_BYTES; l++)
      if (lanes[l] && rng.pct(w.strb_mode == STRB_RANDOM ? 70 : 15)) s[l] = 1'b1;
    return s;
  endfunction

  // ---- Completion ------------------------------------------------------------------------
  function automatic void finish(io_out_t o, bit write);
    int latency;
    latency = cycle - o.start;
    if (latency > max_latency) max_latency = latency;
    resp_of[o.seq] = o.worst;
    done_at[o.seq] = cycle;
    if (o.worst != int'(RESP_OKAY)) slverr_count++;
    if (write) begin
      writes_done++;
      foreach (wr_line[i]) begin
        if (wr_line_id[i] == o.id) begin
          wr_line.delete(i);
          wr_line_id.delete(i);
          break;
        end
      end
    end else reads_done++;
  endfunction

  function automatic int find_out(ref io_out_t q[$], input int id);
    foreach (q[i]) if (q[i].id == id) return i;
    return -1;
  endfunction

  // ---- Drive and monitor ---------------------------------------------------------------
  always @(posedge clk) begin
    if (!rst_n) begin
      clear();
      awvalid <= 1'b0;
      wvalid  <= 1'b0;
      arvalid <= 1'b0;
      rready  <= 1'b0;
      bready  <= 1'b0;
      awid    <= '0;
      awaddr  <= '0;
      awlen   <= '0;
      awsize  <= '0;
      awburst <= '0;
      awlock  <= 1'b0;
      awcache <= '0;
      awprot  <= '0;
      awqos   <= '0;
      awuser  <= '0;
      wdata   <= '0;
      wstrb   <= '0;
      wlast   <= 1'b0;
      arid    <= '0;
      araddr  <= '0;
      arlen   <= '0;
      arsize  <= '0;
      arburst <= '0;
      arlock  <= 1'b0;
      arcache <= '0;
      arprot  <= '0;
      arqos   <= '0;
    end else begin
      // ---- Handshakes of the cycle that ended ----
      if (arvalid && arready) begin
        io_cmd_t c;
        c = ar_q.pop_front();
        last_progress = cycle;
        if (model_on)
          model_add(hkm_io_ar(cycle, int'(arid), longint'(araddr), int'(arlen), int'(arsize),
                              int'(arburst), int'(arlock), int'(arqos)));
        rd_out.push_back('{seq: c.seq, beat: 0, len: c.len, id: c.id, start: cycle, worst: 0});
        if (rd_out.size() > rd_outstanding_max) rd_outstanding_max = rd_out.size();
      end
      if (awvalid && awready) begin
        io_cmd_t c;
        c = aw_q.pop_front();
        last_progress = cycle;
        if (model_on)
          model_add(hkm_io_aw(cycle, int'(awid), longint'(awaddr), int'(awlen), int'(awsize),
                              int'(awburst), int'(awlock), int'(awuser.valid),
                              int'(awuser.target), int'(awqos)));
        wr_out.push_back('{seq: c.seq, beat: 0, len: c.len, id: c.id, start: cycle, worst: 0});
        for (int b = 0; b <= c.len; b++)
          w_q.push_back('{seq: c.seq, addr: c.addr, beat: b, len: c.len, size: c.size,
                          burst: c.burst, strb_mode: c.strb_mode});
      end
      if (wvalid && wready) begin
        last_progress = cycle;
        if (model_on) model_add(hkm_io_w(cycle, wdata, wstrb, int'(wlast)));
        if (verbose >= 3) $display("%8d io W  last %0d strb %h d %h", cycle, wlast, wstrb, wdata);
        void'(w_q.pop_front());
      end
      if (rvalid && rready) begin
        int i;
        last_progress = cycle;
        r_beats++;
        if (model_on) model_add(hkm_io_r(cycle, int'(rid), rdata, int'(rresp), int'(rlast)));
        i = find_out(rd_out, int'(rid));
        if (r_burst_id >= 0 && int'(rid) != r_burst_id)
          tb_error($sformatf("I/O: R beat with ID %0d inside the burst of ID %0d", rid, r_burst_id));
        r_burst_id = rlast ? -1 : int'(rid);
        if (i < 0) tb_error($sformatf("I/O: R beat with ID %0d and no read outstanding", rid));
        else begin
          if (rd_out[i].beat < 2) rdata_of[rd_out[i].seq][rd_out[i].beat*DATA_W+:DATA_W] = rdata;
          if (rresp > rd_out[i].worst) rd_out[i].worst = int'(rresp);
          if (rlast != (rd_out[i].beat == rd_out[i].len))
            tb_error($sformatf("I/O: RLAST %0d on beat %0d of a %0d-beat read", rlast,
                               rd_out[i].beat, rd_out[i].len + 1));
          rd_out[i].beat++;
          if (rd_out[i].beat > rd_out[i].len) begin
            finish(rd_out[i], 1'b0);
            rd_out.delete(i);
          end
        end
      end
      if (bvalid && bready) begin
        int i;
        last_progress = cycle;
        b_count++;
        if (model_on) model_add(hkm_io_b(cycle, int'(bid), int'(bresp)));
        i = find_out(wr_out, int'(bid));
        if (i < 0) tb_error($sformatf("I/O: B with ID %0d and no write outstanding", bid));
        else begin
          wr_out[i].worst = int'(bresp);
          finish(wr_out[i], 1'b1);
          wr_out.delete(i);
        end
      end

      if (rd_out.size() + wr_out.size() > IO_TRK_MAX)
        tb_error($sformatf("I/O: %0d operations accepted, above the %0d slots", rd_out.size() +
                           wr_out.size(), IO_TRK_MAX));

      // ---- New traffic ----
      if (random_io && random_on) random_step();

      // ---- Drive the next cycle ----
      if (!(arvalid && !arready)) begin
        if (ar_q.size() > 0 && !rng.pct(valid_gap_pct)) begin
          arvalid <= 1'b1;
          arid    <= ID_W'(ar_q[0].id);
          araddr  <= addr_t'(ar_q[0].addr);
          arlen   <= 8'(ar_q[0].len);
          arsize  <= 3'(ar_q[0].size);
          arburst <= 2'(ar_q[0].burst);
          arlock  <= ar_q[0].lock;
          arqos   <= ar_q[0].qos;
          arcache <= 4'b0010;
        end else arvalid <= 1'b0;
      end
      if (!(awvalid && !awready)) begin
        if (aw_q.size() > 0 && !rng.pct(valid_gap_pct)) begin
          awvalid <= 1'b1;
          awid    <= ID_W'(aw_q[0].id);
          awaddr  <= addr_t'(aw_q[0].addr);
          awlen   <= 8'(aw_q[0].len);
          awsize  <= 3'(aw_q[0].size);
          awburst <= 2'(aw_q[0].burst);
          awlock  <= aw_q[0].lock;
          awqos   <= aw_q[0].qos;
          awcache <= 4'b0010;
          awuser  <= aw_q[0].stash >= 0 ? '{valid: 1'b1, target: agent_t'(aw_q[0].stash)} : '0;
        end else awvalid <= 1'b0;
      end
      if (!(wvalid && !wready)) begin
        if (w_q.size() > 0 && !rng.pct(valid_gap_pct)) begin
          wvalid <= 1'b1;
          wdata  <= {rng.next64(), rng.next64(), rng.next64(), rng.next64()};
          wstrb  <= pick_strobes(w_q[0]);
          wlast  <= w_q[0].beat == w_q[0].len;
        end else wvalid <= 1'b0;
      end
      rready <= !r_stall && rng.pct(rready_pct);
      bready <= rng.pct(bready_pct);
    end
  end

  // ---- Slave handshake rules --------------------------------------------------------------
  a_r_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      rvalid && !rready |=> rvalid && $stable(rid) && $stable(rdata) && $stable(rresp) && $stable(rlast))
  else begin
    $error("I/O slave dropped or changed R before RREADY");
    tb_errors++;
  end

  a_b_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      bvalid && !bready |=> bvalid && $stable(bid) && $stable(bresp))
  else begin
    $error("I/O slave dropped or changed B before BREADY");
    tb_errors++;
  end

endmodule
