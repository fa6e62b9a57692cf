package gt_csr_pkg;

  import gt_regs_pkg::*;

  localparam int unsigned DATA_W = 32;
  localparam int unsigned ADDR_W = 16;
  localparam int unsigned STRB_W = DATA_W / 8;
  localparam int unsigned COUNT_W = 16;
  localparam int unsigned SHADOW_INDEX_W = $clog2(SHADOW_WORDS);

  // calibration counters in address order: fired, read out, refused, missed, skipped
  localparam int unsigned CAL_COUNTERS = 5;

  // plain read-write registers held in gt_csr_ctrl
  localparam int unsigned NUM_PLAIN = 19;

  typedef enum int unsigned {
    PLAIN_SCRATCH          = 0,
    PLAIN_IRQ_MASK         = 1,
    PLAIN_INJECT_ADDR      = 2,
    PLAIN_LRX_CFG          = 3,
    PLAIN_HIST_CFG         = 4,
    PLAIN_HIST_GAP         = 5,
    PLAIN_SRP_CFG          = 6,
    PLAIN_L1B_LATENCY      = 7,
    PLAIN_THROTTLE_WARN    = 8,
    PLAIN_THROTTLE_BUSY    = 9,
    PLAIN_RIN_TIMEOUT      = 10,
    PLAIN_FILTER_CFG       = 11,
    PLAIN_FILTER_MIN_STAGE = 12,
    PLAIN_FILTER_MAX_STAGE = 13,
    PLAIN_FILTER_PEDESTAL  = 14,
    PLAIN_FILTER_THR_LOSS  = 15,
    PLAIN_SPY_CFG          = 16,
    PLAIN_THROTTLE_HYST    = 17,
    PLAIN_CTRL             = 18
  } gt_csr_plain_e;

  function automatic logic [ADDR_W-1:0] plain_addr(int unsigned index);
    case (index)
      PLAIN_SCRATCH:          return SCRATCH_ADDR;
      PLAIN_IRQ_MASK:         return IRQ_MASK_ADDR;
      PLAIN_INJECT_ADDR:      return INJECT_ADDR_ADDR;
      PLAIN_LRX_CFG:          return LRX_CFG_ADDR;
      PLAIN_HIST_CFG:         return HIST_CFG_ADDR;
      PLAIN_HIST_GAP:         return HIST_GAP_ADDR;
      PLAIN_SRP_CFG:          return SRP_CFG_ADDR;
      PLAIN_L1B_LATENCY:      return L1B_LATENCY_ADDR;
      PLAIN_THROTTLE_WARN:    return THROTTLE_WARN_ADDR;
      PLAIN_THROTTLE_BUSY:    return THROTTLE_BUSY_ADDR;
      PLAIN_RIN_TIMEOUT:      return RIN_TIMEOUT_ADDR;
      PLAIN_FILTER_CFG:       return FILTER_CFG_ADDR;
      PLAIN_FILTER_MIN_STAGE: return FILTER_MIN_STAGE_ADDR;
      PLAIN_FILTER_MAX_STAGE: return FILTER_MAX_STAGE_ADDR;
      PLAIN_FILTER_PEDESTAL:  return FILTER_PEDESTAL_ADDR;
      PLAIN_FILTER_THR_LOSS:  return FILTER_THR_LOSS_ADDR;
      PLAIN_THROTTLE_HYST:    return THROTTLE_HYST_ADDR;
      PLAIN_CTRL:             return CTRL_ADDR;
      default:                return SPY_CFG_ADDR;
    endcase
  endfunction

  function automatic logic [DATA_W-1:0] plain_mask(int unsigned index);
    case (index)
      PLAIN_SCRATCH:          return SCRATCH_MASK;
      PLAIN_IRQ_MASK:         return IRQ_MASK_MASK;
      PLAIN_INJECT_ADDR:      return INJECT_ADDR_MASK;
      PLAIN_LRX_CFG:          return LRX_CFG_MASK;
      PLAIN_HIST_CFG:         return HIST_CFG_MASK;
      PLAIN_HIST_GAP:         return HIST_GAP_MASK;
      PLAIN_SRP_CFG:          return SRP_CFG_MASK;
      PLAIN_L1B_LATENCY:      return L1B_LATENCY_MASK;
      PLAIN_THROTTLE_WARN:    return THROTTLE_WARN_MASK;
      PLAIN_THROTTLE_BUSY:    return THROTTLE_BUSY_MASK;
      PLAIN_RIN_TIMEOUT:      return RIN_TIMEOUT_MASK;
      PLAIN_FILTER_CFG:       return FILTER_CFG_MASK;
      PLAIN_FILTER_MIN_STAGE: return FILTER_MIN_STAGE_MASK;
      PLAIN_FILTER_MAX_STAGE: return FILTER_MAX_STAGE_MASK;
      PLAIN_FILTER_PEDESTAL:  return FILTER_PEDESTAL_MASK;
      PLAIN_FILTER_THR_LOSS:  return FILTER_THR_LOSS_MASK;
      PLAIN_THROTTLE_HYST:    return THROTTLE_HYST_MASK;
      PLAIN_CTRL:             return CTRL_MASK;
      default:                return SPY_CFG_MASK;
    endcase
  endfunction

  function automatic logic [DATA_W-1:0] plain_reset(int unsigned index);
    case (index)
      PLAIN_SCRATCH:          return SCRATCH_RESET;
      PLAIN_IRQ_MASK:         return IRQ_MASK_RESET;
      PLAIN_INJECT_ADDR:      return INJECT_ADDR_RESET;
      PLAIN_LRX_CFG:          return LRX_CFG_RESET;
      PLAIN_HIST_CFG:         return HIST_CFG_RESET;
      PLAIN_HIST_GAP:         return HIST_GAP_RESET;
      PLAIN_SRP_CFG:          return SRP_CFG_RESET;
      PLAIN_L1B_LATENCY:      return L1B_LATENCY_RESET;
      PLAIN_THROTTLE_WARN:    return THROTTLE_WARN_RESET;
      PLAIN_THROTTLE_BUSY:    return THROTTLE_BUSY_RESET;
      PLAIN_RIN_TIMEOUT:      return RIN_TIMEOUT_RESET;
      PLAIN_FILTER_CFG:       return FILTER_CFG_RESET;
      PLAIN_FILTER_MIN_STAGE: return FILTER_MIN_STAGE_RESET;
      PLAIN_FILTER_MAX_STAGE: return FILTER_MAX_STAGE_RESET;
      PLAIN_FILTER_PEDESTAL:  return FILTER_PEDESTAL_RESET;
      PLAIN_FILTER_THR_LOSS:  return FILTER_THR_LOSS_RESET;
      PLAIN_THROTTLE_HYST:    return THROTTLE_HYST_RESET;
      PLAIN_CTRL:             return CTRL_RESET;
      default:                return SPY_CFG_RESET;
    endcase
  endfunction

  // write request of the APB port, valid in the cycle the transfer completes
  typedef struct packed {
    logic              valid;
    logic [ADDR_W-1:0] addr;
    logic [DATA_W-1:0] data;
    logic [DATA_W-1:0] mask;
  } gt_csr_write_t;

  // decode of one register block for the address of a starting transfer
  typedef struct packed {
    logic              hit;
    logic              read_only;
    logic [DATA_W-1:0] data;
  } gt_csr_read_t;

  // writes a register word under a write mask
  function automatic logic [DATA_W-1:0] masked_write(
      logic [DATA_W-1:0] old_value, logic [DATA_W-1:0] data, logic [DATA_W-1:0] write_mask,
      logic [DATA_W-1:0] field_mask);
    logic [DATA_W-1:0] mask;
    mask = write_mask & field_mask;
    return (old_value & ~mask) | (data & mask);
  endfunction

endpackage
