// ============================================================================
// hk_tb_apb.svh  APB master and interrupt monitor of tb_top
// ============================================================================

// ---- Bus state -------------------------------------------------------------------
// Driven at the falling edge, so the design samples stable values. Completion
// is sampled at the rising edge, where outputs still hold the ending cycle.
int apb_reads;
int apb_writes;
int apb_errors;
int apb_wait_max;
int apb_last_wait;
int irq_rises;
int irq_first;
bit irq_last;

localparam int APB_TIMEOUT = 1000;

task automatic apb_idle();
  apb_psel    = 1'b0;
  apb_penable = 1'b0;
  apb_pwrite  = 1'b0;
  apb_paddr   = '0;
  apb_pwdata  = '0;
endtask

// One transfer, starting with its setup phase at the next falling edge. With
// now set, the setup phase is driven at once, so a caller already at a falling
// edge gets its setup phase in the cycle that follows.
task automatic apb_transfer(bit write, int addr, bit [31:0] wdata, bit now, output bit [31:0] rdata,
                            output bit err);
  int waited;
  if (!now) @(negedge clk);
  apb_psel    = 1'b1;
  apb_penable = 1'b0;
  apb_pwrite  = write;
  apb_paddr   = 12'(addr);
  apb_pwdata  = write ? wdata : 32'h0bad_f00d;
  @(negedge clk);
  apb_penable = 1'b1;
  waited      = 0;
  forever begin
    @(posedge clk);
    if (apb_pready) break;
    waited++;
    if (waited > APB_TIMEOUT)
      fail($sformatf(
           "APB %s of 0x%03h not ready after %0d cycles", write ? "write" : "read", addr, waited));
  end
  rdata = apb_prdata;
  err = apb_pslverr;
  if (model_on && !err) model_add(hkm_apb(cycle, int'(write), addr, int'(write ? wdata : rdata)));
  if (model_on && err) model_add(hkm_apb_err(cycle, int'(write), addr, int'(write ? wdata : rdata)));
  last_progress = cycle;
  apb_last_wait = waited;
  if (waited > apb_wait_max) apb_wait_max = waited;
  if (write) apb_writes++;
  else apb_reads++;
  if (err) apb_errors++;
  @(negedge clk);
  apb_idle();
  if (verbose >= 1)
    $display(
        "%8d apb %s 0x%03h %08h%s",
        cycle,
        write ? "wr" : "rd",
        addr,
        write ? wdata : rdata,
        err ? " PSLVERR" : ""
    );
endtask

task automatic apb_read_err(int addr, output bit [31:0] data, output bit err);
  apb_transfer(1'b0, addr, '0, 1'b0, data, err);
endtask

task automatic apb_write_err(int addr, bit [31:0] data, output bit err);
  bit [31:0] unused;
  apb_transfer(1'b1, addr, data, 1'b0, unused, err);
endtask

// Accesses that must succeed
task automatic apb_read(int addr, output bit [31:0] data);
  bit err;
  apb_read_err(addr, data, err);
  if (err) fail($sformatf("APB read of 0x%03h ended with PSLVERR", addr));
endtask

task automatic apb_write(int addr, bit [31:0] data);
  bit err;
  apb_write_err(addr, data, err);
  if (err) fail($sformatf("APB write of 0x%03h ended with PSLVERR", addr));
endtask

// ---- Interrupt monitor -------------------------------------------------------------
always @(posedge clk) begin
  if (!rst_n) begin
    irq_last = 1'b0;
  end else begin
    if (irq && !irq_last) begin
      irq_rises++;
      if (irq_first < 0) irq_first = cycle;
    end
    irq_last = irq;
  end
end

function automatic void apb_clear_counts();
  apb_reads    = 0;
  apb_writes   = 0;
  apb_errors   = 0;
  apb_wait_max = 0;
  irq_rises    = 0;
  irq_first    = -1;
endfunction

// ---- QoS registers -------------------------------------------------------------------
localparam int QOS_MAP = 'h100;
localparam int QOS_HELD = 'h120;
localparam int QOS_CTRL = 'h124;
localparam bit [31:0] QOS_CTRL_CLEAR = 32'h100;

function automatic int QOS_PART(int c);
  return 'h110 + 4 * c;
endfunction

function automatic int QOS_RETRY(int c);
  return 'h130 + 4 * c;
endfunction

// The class of each QoS value, value v in bits 2v+1:2v
function automatic bit [31:0] qos_map_word(int classes[NUM_QOS]);
  bit [31:0] w;
  w = '0;
  for (int v = 0; v < NUM_QOS; v++) w[2*v+:2] = 2'(classes[v]);
  return w;
endfunction

task automatic qos_map_write(bit [31:0] map);
  apb_write(QOS_MAP, map);
endtask

// A partition write, which the block may refuse with PSLVERR
task automatic qos_part_write(int c, int reserve, int limit, output bit refused);
  apb_write_err(QOS_PART(c), (32'(limit) << 16) | 32'(reserve), refused);
endtask

task automatic qos_part_read(int c, output int reserve, output int limit);
  bit [31:0] data;
  apb_read(QOS_PART(c), data);
  reserve = int'(data[5:0]);
  limit   = int'(data[21:16]);
endtask

task automatic qos_held_read(output int held[NUM_CLS]);
  bit [31:0] data;
  apb_read(QOS_HELD, data);
  for (int c = 0; c < NUM_CLS; c++) held[c] = int'(data[8*c+:6]);
endtask

task automatic qos_ctrl_write(int mem_qos, bit clear);
  apb_write(QOS_CTRL, (clear ? QOS_CTRL_CLEAR : 32'h0) | 32'(mem_qos & 'hf));
endtask

task automatic qos_retry_read(int c, output int count);
  bit [31:0] data;
  apb_read(QOS_RETRY(c), data);
  count = int'(data[15:0]);
endtask
