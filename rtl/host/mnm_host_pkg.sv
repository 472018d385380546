// =============================================================================
// mnm_host_pkg.sv : host interface register map and local types
// =============================================================================

package mnm_host_pkg;

  // ---------------------------------------------------------------------------
  // Sizes
  // ---------------------------------------------------------------------------
  localparam int unsigned NUM_SOURCES = 5;
  localparam int unsigned NUM_RINGS = 2;
  localparam int unsigned RING_PTR_W = 16;
  localparam int unsigned RING_BASE_W = 27;
  localparam int unsigned MRING_SLOTS = 128;
  localparam int unsigned BRING_SLOTS = 16;
  localparam int unsigned BRING_RAM_WORDS = 256;
  localparam int unsigned SLOT_W = $clog2(MRING_SLOTS);
  localparam int unsigned WORD_SEL_W = 3;
  localparam int unsigned MAX_OUTSTANDING = 4;
  localparam int unsigned NUM_IRQ = 11;
  localparam int unsigned COAL_TIMER_W = 26;
  localparam int unsigned DROP_COUNT_W = 32;

  // Record source order of the arbiter
  localparam int unsigned SOURCE_LOOP = 0;
  localparam int unsigned SOURCE_TBASE = 1;
  localparam int unsigned SOURCE_ACQ = 2;
  localparam int unsigned SOURCE_SNAP = 3;
  localparam int unsigned SOURCE_POST = 4;

  localparam logic [1:0] AXI_RESP_OKAY = 2'b00;

  // ---------------------------------------------------------------------------
  // Register offsets
  // ---------------------------------------------------------------------------
  localparam logic [11:0] REG_ID = 12'h000;
  localparam logic [11:0] REG_CTRL = 12'h004;
  localparam logic [11:0] REG_STATUS = 12'h008;
  localparam logic [11:0] REG_IRQ_STATUS = 12'h00C;
  localparam logic [11:0] REG_IRQ_ENABLE = 12'h010;
  localparam logic [11:0] REG_IRQ_COAL = 12'h014;

  localparam logic [11:0] REG_FE_CTRL = 12'h040;
  localparam logic [11:0] REG_BLANK_CFG = 12'h044;
  localparam logic [11:0] REG_AGC_WINDOW = 12'h048;
  localparam logic [11:0] REG_AGC_I_MAG = 12'h04C;
  localparam logic [11:0] REG_AGC_I_POS = 12'h050;
  localparam logic [11:0] REG_AGC_Q_MAG = 12'h054;
  localparam logic [11:0] REG_AGC_Q_POS = 12'h058;
  localparam logic [11:0] REG_FE_GAPS = 12'h05C;
  localparam logic [11:0] REG_FE_OVERFLOWS = 12'h060;
  localparam logic [11:0] REG_FE_BLANKED = 12'h064;
  localparam logic [11:0] REG_FE_START_LO = 12'h068;
  localparam logic [11:0] REG_FE_START_HI = 12'h06C;

  localparam logic [11:0] REG_RXTIME_LO = 12'h080;
  localparam logic [11:0] REG_RXTIME_HI = 12'h084;
  localparam logic [11:0] REG_MEAS_CTRL = 12'h088;
  localparam logic [11:0] REG_MEAS_COUNT = 12'h08C;
  localparam logic [11:0] REG_PPS_TIME_LO = 12'h090;
  localparam logic [11:0] REG_PPS_TIME_HI = 12'h094;
  localparam logic [11:0] REG_PPS_PERIOD = 12'h098;
  localparam logic [11:0] REG_PPS_CTRL = 12'h09C;
  localparam logic [11:0] REG_TMARK_LO = 12'h0A0;
  localparam logic [11:0] REG_TMARK_HI = 12'h0A4;
  localparam logic [11:0] REG_TMARK_LOST = 12'h0A8;
  localparam logic [11:0] REG_SKIP_COUNT = 12'h0AC;
  localparam logic [11:0] REG_WAKE_T1_LO = 12'h0B0;
  localparam logic [11:0] REG_WAKE_T1_HI = 12'h0B4;

  localparam logic [11:0] REG_PWR_CTRL = 12'h0C0;
  localparam logic [11:0] REG_PWR_STATUS = 12'h0C4;
  localparam logic [11:0] REG_TICK_COUNT = 12'h0C8;
  localparam logic [11:0] REG_CAL_VALUE = 12'h0CC;
  localparam logic [11:0] REG_CYCLE_COUNT = 12'h0D0;
  localparam logic [11:0] REG_ENG0_ON = 12'h0D4;
  localparam logic [11:0] REG_ENG1_ON = 12'h0D8;
  localparam logic [11:0] REG_COUNT_CLEAR = 12'h0DC;
  localparam logic [11:0] REG_SLEEP_CTRL = 12'h0E0;
  localparam logic [11:0] REG_SLEEP_REQ = 12'h0E4;
  localparam logic [11:0] REG_SLEEP_TICKS = 12'h0E8;
  localparam logic [11:0] REG_WAKE_MS = 12'h0EC;
  localparam logic [11:0] REG_SLEEP_STATUS = 12'h0F0;
  localparam logic [11:0] REG_SLEEP_COUNT = 12'h0F4;
  localparam logic [11:0] REG_SLEEP_ELAPSED = 12'h0F8;
  localparam logic [11:0] REG_SLEEP_RESUME = 12'h0FC;

  localparam logic [11:0] REG_JOB_PRN = 12'h100;
  localparam logic [11:0] REG_JOB_DOPPLER = 12'h104;
  localparam logic [11:0] REG_JOB_STEP = 12'h108;
  localparam logic [11:0] REG_JOB_BINS = 12'h10C;
  localparam logic [11:0] REG_JOB_SEGMENT = 12'h110;
  localparam logic [11:0] REG_JOB_CONTROL = 12'h114;
  localparam logic [11:0] REG_JOB_THRESHOLD = 12'h118;
  localparam logic [11:0] REG_JOB_PUSH = 12'h11C;
  localparam logic [11:0] REG_ACQ_STATUS = 12'h120;
  localparam logic [11:0] REG_ACQ_ABORT = 12'h124;
  localparam logic [11:0] REG_SNAP_CTRL = 12'h128;
  localparam logic [11:0] REG_SNAP_TIME_LO = 12'h12C;
  localparam logic [11:0] REG_SNAP_TIME_HI = 12'h130;
  localparam logic [11:0] REG_SNAP_T0_LO = 12'h134;
  localparam logic [11:0] REG_SNAP_T0_HI = 12'h138;
  localparam logic [11:0] REG_JOB_FOLD = 12'h140;

  localparam logic [11:0] REG_CH_PRN = 12'h200;
  localparam logic [11:0] REG_CH_CODE_CHIP = 12'h204;
  localparam logic [11:0] REG_CH_CODE_FRAC = 12'h208;
  localparam logic [11:0] REG_CH_CODE_RATE = 12'h20C;
  localparam logic [11:0] REG_CH_CARR_PHASE = 12'h210;
  localparam logic [11:0] REG_CH_CARR_FREQ = 12'h214;
  localparam logic [11:0] REG_CH_SPACING = 12'h218;
  localparam logic [11:0] REG_CH_MODE = 12'h21C;
  localparam logic [11:0] REG_CH_COMMIT = 12'h220;
  localparam logic [11:0] REG_CH_STATUS = 12'h224;
  localparam logic [11:0] REG_CH_ENABLED = 12'h228;
  localparam logic [11:0] REG_CH_COMMIT_BLOCK = 12'h22C;

  // Loop page, 0x400 to 0x47F
  localparam logic [4:0] LOOP_PAGE = 5'b0100_0;
  localparam logic [11:0] REG_LOOP_CTRL = 12'h400;
  localparam logic [11:0] REG_PLL_K1 = 12'h404;
  localparam logic [11:0] REG_PLL_K2 = 12'h408;
  localparam logic [11:0] REG_PLL_K3 = 12'h40C;
  localparam logic [11:0] REG_FLL_K1 = 12'h410;
  localparam logic [11:0] REG_FLL_K2 = 12'h414;
  localparam logic [11:0] REG_DLL_K1 = 12'h418;
  localparam logic [11:0] REG_DLL_K2 = 12'h41C;
  localparam logic [11:0] REG_CODE_AID = 12'h420;
  localparam logic [11:0] REG_PLOCK_THR = 12'h424;
  localparam logic [11:0] REG_CLOCK_THR = 12'h428;
  localparam logic [11:0] REG_PLL_BIT_K1 = 12'h42C;
  localparam logic [11:0] REG_PLL_BIT_K2 = 12'h430;
  localparam logic [11:0] REG_PLL_BIT_K3 = 12'h434;
  localparam logic [11:0] REG_FLL_BIT_K1 = 12'h438;
  localparam logic [11:0] REG_FLL_BIT_K2 = 12'h43C;
  localparam logic [11:0] REG_BSYNC_CFG = 12'h440;
  localparam logic [11:0] REG_LOSS_CFG = 12'h444;
  localparam logic [11:0] REG_REACQ_STEP = 12'h448;
  localparam logic [11:0] REG_REACQ_BINS = 12'h44C;
  localparam logic [11:0] REG_REACQ_SEGMENT = 12'h450;
  localparam logic [11:0] REG_REACQ_CONTROL = 12'h454;
  localparam logic [11:0] REG_REACQ_THRESHOLD = 12'h458;
  localparam logic [11:0] REG_BSYNC_STATUS = 12'h460;
  localparam logic [11:0] REG_LOST_STATUS = 12'h464;
  localparam logic [11:0] REG_REACQ_PENDING = 12'h468;
  localparam logic [11:0] REG_REACQ_PUSHED = 12'h46C;
  localparam logic [11:0] REG_REACQ_REFUSED = 12'h470;
  localparam logic [11:0] REG_REACQ_CANCELLED = 12'h474;
  localparam logic [11:0] REG_POST_DROPS = 12'h478;
  localparam logic [11:0] REG_POST_CLEAR = 12'h47C;

  // Ring registers sit at 0x300 (measurement) and 0x320 (bits)
  localparam logic [5:0] RING_PAGE = 6'b0011_00;
  localparam logic [2:0] RING_BASE = 3'd0;
  localparam logic [2:0] RING_SIZE = 3'd1;
  localparam logic [2:0] RING_RPTR = 3'd2;
  localparam logic [2:0] RING_WPTR = 3'd3;
  localparam logic [2:0] RING_CTRL = 3'd4;
  localparam logic [2:0] RING_STATUS = 3'd5;
  localparam logic [2:0] RING_DROPS = 3'd6;

  localparam logic [31:0] BLOCK_ID = 32'h4D4E_4D01;

  // ---------------------------------------------------------------------------
  // Interrupt causes
  // ---------------------------------------------------------------------------
  localparam int unsigned IRQ_MRING = 0;
  localparam int unsigned IRQ_BRING = 1;
  localparam int unsigned IRQ_MRING_ERR = 2;
  localparam int unsigned IRQ_BRING_ERR = 3;
  localparam int unsigned IRQ_MRING_DROP = 4;
  localparam int unsigned IRQ_BRING_DROP = 5;
  localparam int unsigned IRQ_ACQ_DONE = 6;
  localparam int unsigned IRQ_LOSS_LOCK = 7;
  localparam int unsigned IRQ_AGC = 8;
  localparam int unsigned IRQ_TIMEMARK = 9;
  localparam int unsigned IRQ_WAKE = 10;

  // ---------------------------------------------------------------------------
  // Types
  // ---------------------------------------------------------------------------
  typedef logic [RING_PTR_W-1:0] ring_ptr_t;
  typedef logic [SLOT_W-1:0] slot_t;

  typedef struct packed {
    logic [RING_BASE_W-1:0] base;
    ring_ptr_t              size;
    ring_ptr_t              rptr;
    logic                   enable;
  } ring_cfg_t;

  // One record for the word reader: read its eight words, or only free it
  typedef struct packed {
    logic  ring;
    slot_t slot;
    logic  skip;
  } read_job_t;

  // Burst awaiting its write response
  typedef struct packed {
    logic ring;
    logic acq;
    logic discard;
  } response_entry_t;

  typedef struct packed {
    logic                           last;
    logic [mnm_pkg::AXI_DATA_W-1:0] data;
  } beat_t;

endpackage
