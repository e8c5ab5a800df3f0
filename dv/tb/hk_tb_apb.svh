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
