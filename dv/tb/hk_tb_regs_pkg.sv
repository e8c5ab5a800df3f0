// ============================================================================
// hk_tb_regs_pkg.sv  Maintenance register map of the specification
// ============================================================================

package hk_tb_regs_pkg;
  import hk_pkg::*;

  // ---- Addresses ---------------------------------------------------------------
  localparam int R_ID = 'h000;
  localparam int R_CONFIG = 'h004;
  localparam int R_SCRUB_CTRL = 'h010;
  localparam int R_SCRUB_INTERVAL = 'h014;
  localparam int R_SCRUB_STATUS = 'h018;
  localparam int R_WALK_START_LO = 'h020;
  localparam int R_WALK_START_HI = 'h024;
  localparam int R_WALK_END_LO = 'h028;
  localparam int R_WALK_END_HI = 'h02C;
  localparam int R_WALK_CMD = 'h030;
  localparam int R_WALK_STATUS = 'h034;
  localparam int R_WALK_PROGRESS = 'h038;
  localparam int R_WALK_RECALLS = 'h03C;
  localparam int R_FENCE_SEQ = 'h040;
  localparam int R_FLUSH_DONE = 'h044;
  localparam int R_STASH_CTRL = 'h050;
  localparam int R_STASH_ACCEPTED = 'h054;
  localparam int R_STASH_DECLINED = 'h058;
  localparam int R_STASH_DROPPED = 'h05C;
  localparam int R_ERR_STATUS = 'h080;
  localparam int R_ERR_ENABLE = 'h084;
  localparam int R_ERR_QUEUE = 'h088;
  localparam int R_ERR_POP = 'h08C;
  localparam int R_ERR_CLEAR = 'h090;
  localparam int R_ERR_HEAD_INFO = 'h0A0;
  localparam int R_ERR_HEAD_ADDR_LO = 'h0A4;
  localparam int R_ERR_HEAD_ADDR_HI = 'h0A8;
  localparam int R_ERR_HEAD_CODE = 'h0AC;
  localparam int R_ERR_COUNT0 = 'h0C0;
  localparam int R_QOS_MAP = 'h100;
  localparam int R_QOS_PART0 = 'h110;
  localparam int R_QOS_HELD = 'h120;
  localparam int R_QOS_CTRL = 'h124;
  localparam int R_QOS_RETRY0 = 'h130;

  // ---- Fields ------------------------------------------------------------------
  localparam bit [31:0] WALK_CMD_RANGE = 32'h1;
  localparam bit [31:0] WALK_CMD_SWEEP = 32'h2;
  localparam bit [31:0] WALK_CMD_CLEAR = 32'h4;

  localparam bit [31:0] WALK_BUSY = 32'h01;
  localparam bit [31:0] WALK_DONE = 32'h02;
  localparam bit [31:0] WALK_FENCE_MET = 32'h04;
  localparam bit [31:0] WALK_CLEARED = 32'h08;
  localparam bit [31:0] WALK_LINE_MODE = 32'h40;
  localparam int WALK_OP_LSB = 4;

  localparam bit [31:0] STASH_ENABLE = 32'h1;
  localparam bit [31:0] STASH_CLEAR = 32'h2;
  localparam int STASH_COUNT_MAX = 'hFFFF;

  localparam int WALK_OP_RANGE = 1;
  localparam int WALK_OP_SWEEP = 2;

  localparam int LOG_DEPTH = 8;
  localparam int ERR_CLASSES = 7;
  localparam bit [31:0] ERR_CLEAR_OVERFLOW = 32'h0001_0000;

  typedef enum int {
    EC_CORR   = 0,
    EC_UNCORR = 1,
    EC_MEM_RD = 2,
    EC_MEM_WR = 3,
    EC_POISON = 4,
    EC_PROTO  = 5,
    EC_FENCE  = 6
  } err_class_t;

  typedef enum int {
    PK_OPCODE = 0,
    PK_SLICE  = 1,
    PK_OWNER  = 2,
    PK_STRAY  = 3,
    PK_SENDER = 4,
    PK_CREDIT = 5
  } proto_kind_t;

  // One record of the error log as the head registers show it
  typedef struct {
    bit     valid;
    bit     src_valid;
    bit     loc_valid;
    int     set;
    int     way;
    int     detail;
    int     cls;
    longint line;
    int     src;
    int     syndrome;
  } err_head_t;

  function automatic err_head_t head_decode(bit [31:0] info, bit [31:0] lo, bit [31:0] hi,
                                            bit [31:0] code);
    err_head_t r;
    r.valid     = info[31];
    r.src_valid = info[30];
    r.loc_valid = info[29];
    r.set       = int'(info[26:16]);
    r.way       = int'(info[11:8]);
    r.detail    = int'(info[6:4]);
    r.cls       = int'(info[2:0]);
    r.line      = longint'({hi[15:0], lo[31:6]});
    r.src       = int'(code[23:16]);
    r.syndrome  = int'(code[7:0]);
    return r;
  endfunction

  // ---- Register table ------------------------------------------------------------
  // Access kinds of a whole register; fields of mixed kinds do not occur.
  typedef enum int {
    ACC_RO,
    ACC_RW,
    ACC_W1C,
    ACC_WO
  } acc_t;

  typedef struct {
    string     name;
    int        addr;
    acc_t      acc;
    bit [31:0] reset;
    bit [31:0] mask;
  } reg_t;

  // Reset values that depend on the variant come from the package
  function automatic void reg_table(output reg_t regs[$]);
    bit [31:0] id;
    bit [31:0] config_value;
    id           = {16'h484E, 8'h03, 7'h0, LP64};
    config_value = {4'h8, 4'h8, 8'h40, 4'hB, 4'hC, 8'(NUM_AGENTS)};
    regs.delete();
    regs.push_back('{"HK_ID", R_ID, ACC_RO, id, 32'hFFFF_FF01});
    regs.push_back('{"HK_CONFIG", R_CONFIG, ACC_RO, config_value, 32'hFFFF_FFFF});
    regs.push_back('{"SCRUB_CTRL", R_SCRUB_CTRL, ACC_RW, 32'h0, 32'h1});
    regs.push_back('{"SCRUB_INTERVAL", R_SCRUB_INTERVAL, ACC_RW, 32'h01_0000, 32'h00FF_FFFF});
    regs.push_back('{"SCRUB_STATUS", R_SCRUB_STATUS, ACC_RO, 32'h0, 32'hFFFF_07FF});
    regs.push_back('{"WALK_START_LO", R_WALK_START_LO, ACC_RW, 32'h0, 32'hFFFF_FFC0});
    regs.push_back('{"WALK_START_HI", R_WALK_START_HI, ACC_RW, 32'h0, 32'h0000_FFFF});
    regs.push_back('{"WALK_END_LO", R_WALK_END_LO, ACC_RW, 32'h0, 32'hFFFF_FFC0});
    regs.push_back('{"WALK_END_HI", R_WALK_END_HI, ACC_RW, 32'h0, 32'h0000_FFFF});
    regs.push_back('{"WALK_CMD", R_WALK_CMD, ACC_WO, 32'h0, 32'h7});
    regs.push_back('{"WALK_STATUS", R_WALK_STATUS, ACC_RO, 32'h0, 32'h7F});
    regs.push_back('{"WALK_PROGRESS", R_WALK_PROGRESS, ACC_RO, 32'h0, 32'h7FF});
    regs.push_back('{"WALK_RECALLS", R_WALK_RECALLS, ACC_RO, 32'h0, 32'hFF_FFFF});
    regs.push_back('{"FENCE_SEQ", R_FENCE_SEQ, ACC_RO, 32'h0, 32'hFFFF_FFFF});
    regs.push_back('{"FLUSH_DONE", R_FLUSH_DONE, ACC_WO, 32'h0, 32'hFFFF_FFFF});
    // CLEAR is write-only and reads as zero, so the RW checks see ENABLE alone
    regs.push_back('{"STASH_CTRL", R_STASH_CTRL, ACC_RW, 32'h0, 32'h1});
    regs.push_back('{"STASH_ACCEPTED", R_STASH_ACCEPTED, ACC_RO, 32'h0, 32'hFFFF});
    regs.push_back('{"STASH_DECLINED", R_STASH_DECLINED, ACC_RO, 32'h0, 32'hFFFF});
    regs.push_back('{"STASH_DROPPED", R_STASH_DROPPED, ACC_RO, 32'h0, 32'hFFFF});
    regs.push_back('{"ERR_STATUS", R_ERR_STATUS, ACC_W1C, 32'h0, 32'h7F});
    regs.push_back('{"ERR_ENABLE", R_ERR_ENABLE, ACC_RW, 32'h0, 32'h7F});
    regs.push_back('{"ERR_QUEUE", R_ERR_QUEUE, ACC_RO, 32'h0, 32'hFFFF_000F});
    regs.push_back('{"ERR_POP", R_ERR_POP, ACC_WO, 32'h0, 32'hFFFF_FFFF});
    regs.push_back('{"ERR_CLEAR", R_ERR_CLEAR, ACC_WO, 32'h0, 32'h0001_007F});
    regs.push_back('{"ERR_HEAD_INFO", R_ERR_HEAD_INFO, ACC_RO, 32'h0, 32'hE7FF_0F77});
    regs.push_back('{"ERR_HEAD_ADDR_LO", R_ERR_HEAD_ADDR_LO, ACC_RO, 32'h0, 32'hFFFF_FFC0});
    regs.push_back('{"ERR_HEAD_ADDR_HI", R_ERR_HEAD_ADDR_HI, ACC_RO, 32'h0, 32'h0000_FFFF});
    regs.push_back('{"ERR_HEAD_CODE", R_ERR_HEAD_CODE, ACC_RO, 32'h0, 32'h00FF_00FF});
    for (int c = 0; c < ERR_CLASSES; c++)
    regs.push_back('{$sformatf("ERR_COUNT%0d", c), R_ERR_COUNT0 + 4 * c, ACC_RO, 32'h0, 32'hFFFF});
  endfunction

  function automatic bit reg_mapped(int addr);
    reg_t regs[$];
    reg_table(regs);
    foreach (regs[i]) if (regs[i].addr == addr) return 1'b1;
    return 1'b0;
  endfunction

endpackage
