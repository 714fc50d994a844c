// Register map of the AXI4-Lite port.
package hem_host_regs_pkg;

  localparam logic [31:0] BLOCK_ID = 32'h48454D01;
  localparam int unsigned WORD_W = 32;
  localparam int unsigned IRQ_W = 7;
  localparam int unsigned GLOBAL_OFF_W = 8;
  localparam int unsigned PART_OFF_W = 6;

  // GLOBAL REGISTERS
  localparam logic [GLOBAL_OFF_W-1:0] REG_ID = 8'h00;
  localparam logic [GLOBAL_OFF_W-1:0] REG_VRFS = 8'h04;
  localparam logic [GLOBAL_OFF_W-1:0] REG_PARTITIONS = 8'h08;
  localparam logic [GLOBAL_OFF_W-1:0] REG_STATUS = 8'h0C;
  localparam logic [GLOBAL_OFF_W-1:0] REG_IRQ_STATUS = 8'h10;
  localparam logic [GLOBAL_OFF_W-1:0] REG_IRQ_ENABLE = 8'h14;
  localparam logic [GLOBAL_OFF_W-1:0] REG_MAX_WEIGHT = 8'h18;
  localparam logic [GLOBAL_OFF_W-1:0] REG_SCRUB_PERIOD = 8'h1C;
  localparam logic [GLOBAL_OFF_W-1:0] REG_MAP_VRF = 8'h20;
  localparam logic [GLOBAL_OFF_W-1:0] REG_MAP_PARTITION = 8'h24;
  localparam logic [GLOBAL_OFF_W-1:0] REG_MAP_STATUS = 8'h28;
  localparam logic [GLOBAL_OFF_W-1:0] REG_RING_STOPPED = 8'h2C;

  localparam logic [GLOBAL_OFF_W-1:0] REG_ECC_LOG_STATUS = 8'h60;
  localparam logic [GLOBAL_OFF_W-1:0] REG_ECC_LOG_WORD = 8'h64;
  localparam logic [GLOBAL_OFF_W-1:0] REG_ECC_LOG_SYNDROME = 8'h68;
  localparam logic [GLOBAL_OFF_W-1:0] REG_ECC_CORRECTED = 8'h6C;
  localparam logic [GLOBAL_OFF_W-1:0] REG_ECC_UNCORRECTABLE = 8'h70;
  localparam logic [GLOBAL_OFF_W-1:0] REG_FAULT_VRF = 8'h74;
  localparam logic [GLOBAL_OFF_W-1:0] REG_FAULT_STATUS = 8'h78;
  localparam logic [GLOBAL_OFF_W-1:0] REG_FAULT_LAST = 8'h7C;

  // ACCOUNT REGISTERS
  localparam logic [GLOBAL_OFF_W-1:0] REG_ACCT_SELECT = 8'h40;
  localparam logic [GLOBAL_OFF_W-1:0] REG_ACCT_RESERVATION = 8'h44;
  localparam logic [GLOBAL_OFF_W-1:0] REG_ACCT_CAP = 8'h48;
  localparam logic [GLOBAL_OFF_W-1:0] REG_ACCT_USED = 8'h4C;
  localparam logic [GLOBAL_OFF_W-1:0] REG_CLASS_FREE = 8'h50;
  localparam logic [GLOBAL_OFF_W-1:0] REG_CLASS_DEFERRED = 8'h54;
  localparam logic [GLOBAL_OFF_W-1:0] REG_ACCT_STATUS = 8'h58;
  localparam int unsigned ACCT_CLASS_LSB = 8;

  // SCRUBBER REGISTERS
  localparam logic [GLOBAL_OFF_W-1:0] REG_SCRUB_CTRL = 8'h80;
  localparam logic [GLOBAL_OFF_W-1:0] REG_SCRUB_CORRECTED = 8'h84;
  localparam logic [GLOBAL_OFF_W-1:0] REG_SCRUB_UNCORRECTABLE = 8'h88;
  localparam logic [GLOBAL_OFF_W-1:0] REG_SCRUB_LOST = 8'h8C;
  localparam logic [GLOBAL_OFF_W-1:0] REG_SCRUB_DROPPED = 8'h90;
  localparam logic [GLOBAL_OFF_W-1:0] REG_SCRUB_PASSES = 8'h94;
  localparam logic [GLOBAL_OFF_W-1:0] REG_SCRUB_PASS_FRAMES = 8'h98;
  localparam logic [GLOBAL_OFF_W-1:0] REG_SCRUB_LOG = 8'h9C;

  // VRF COUNTER REGISTERS
  localparam logic [GLOBAL_OFF_W-1:0] REG_CTR_VRF = 8'hA0;
  localparam logic [GLOBAL_OFF_W-1:0] REG_CTR_CTRL = 8'hA4;
  localparam logic [GLOBAL_OFF_W-1:0] REG_CTR_HIT_LO = 8'hA8;
  localparam logic [GLOBAL_OFF_W-1:0] REG_CTR_HIT_HI = 8'hAC;
  localparam logic [GLOBAL_OFF_W-1:0] REG_CTR_MISS_LO = 8'hB0;
  localparam logic [GLOBAL_OFF_W-1:0] REG_CTR_MISS_HI = 8'hB4;
  localparam logic [GLOBAL_OFF_W-1:0] REG_CTR_ERROR_LO = 8'hB8;
  localparam logic [GLOBAL_OFF_W-1:0] REG_CTR_ERROR_HI = 8'hBC;

  localparam logic [GLOBAL_OFF_W-1:0] REG_WALK_CHUNK = 8'hC0;

  // PARTITION REGISTERS
  localparam logic [PART_OFF_W-1:0] REG_CMD_BASE_LO = 6'h00;
  localparam logic [PART_OFF_W-1:0] REG_CMD_BASE_HI = 6'h04;
  localparam logic [PART_OFF_W-1:0] REG_CMD_SIZE = 6'h08;
  localparam logic [PART_OFF_W-1:0] REG_CMD_PROD = 6'h0C;
  localparam logic [PART_OFF_W-1:0] REG_CMD_CONS = 6'h10;
  localparam logic [PART_OFF_W-1:0] REG_CPL_BASE_LO = 6'h14;
  localparam logic [PART_OFF_W-1:0] REG_CPL_BASE_HI = 6'h18;
  localparam logic [PART_OFF_W-1:0] REG_CPL_SIZE = 6'h1C;
  localparam logic [PART_OFF_W-1:0] REG_CPL_PROD = 6'h20;
  localparam logic [PART_OFF_W-1:0] REG_CPL_CONS = 6'h24;
  localparam logic [PART_OFF_W-1:0] REG_WEIGHT = 6'h28;
  localparam logic [PART_OFF_W-1:0] REG_CTRL = 6'h2C;
  localparam logic [PART_OFF_W-1:0] REG_PART_STATUS = 6'h30;

  // IRQ bits
  localparam int unsigned IRQ_CPL = 0;
  localparam int unsigned IRQ_RING_ERROR = 1;
  localparam int unsigned IRQ_MAP_REFUSED = 2;
  localparam int unsigned IRQ_ECC = 3;
  localparam int unsigned IRQ_RESV_REFUSED = 4;
  localparam int unsigned IRQ_SCRUB = 5;
  localparam int unsigned IRQ_FAULT = 6;

  function automatic logic [WORD_W-1:0] merge_bytes(
      logic [WORD_W-1:0] old_value, logic [WORD_W-1:0] new_value, logic [3:0] strobe);
    logic [WORD_W-1:0] result;
    for (int unsigned b = 0; b < 4; b++) begin
      result[8*b+:8] = strobe[b] ? new_value[8*b+:8] : old_value[8*b+:8];
    end
    return result;
  endfunction

endpackage
