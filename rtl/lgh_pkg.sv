// ----------------------------------------------------------------------------
// lgh_pkg.sv
// Shared parameters, types and interface structs
// ----------------------------------------------------------------------------

// Queue sizes of the product. Layout and netlist runs may build smaller
// queues by defining these on the command line.
`ifndef LGH_LQ_N
`define LGH_LQ_N 64
`endif
`ifndef LGH_SQ_N
`define LGH_SQ_N 48
`endif
`ifndef LGH_SB_N
`define LGH_SB_N 16
`endif
`ifndef LGH_MSHR_N
`define LGH_MSHR_N 16
`endif
`ifndef LGH_WB_N
`define LGH_WB_N 8
`endif
`ifndef LGH_TLB_N
`define LGH_TLB_N 48
`endif

// Every unit uses its own subset of the shared constants
/* verilator lint_off UNUSEDPARAM */
package lgh_pkg;

  // --------------------------------------------------------------------------
  // Sizes
  // --------------------------------------------------------------------------

  localparam int unsigned XLEN         = 64;
  localparam int unsigned VA_W         = 48;
  localparam int unsigned PA_W         = 56;
  localparam int unsigned PAGE_OFF_W   = 12;
  localparam int unsigned VPN_W        = VA_W - PAGE_OFF_W;
  localparam int unsigned PPN_W        = PA_W - PAGE_OFF_W;
  localparam int unsigned ASID_W       = 16;
  localparam int unsigned IMM_W        = 12;
  localparam int unsigned ROB_ID_W     = 8;
  localparam int unsigned DISP_PC_W    = 16;
  localparam int unsigned FENCE_FM_W   = 4;
  localparam logic [FENCE_FM_W-1:0] FENCE_FM_TSO = 4'b1000;

  localparam int unsigned LINE_BYTES   = 64;
  localparam int unsigned LINE_OFF_W   = 6;
  localparam int unsigned LINE_W       = PA_W - LINE_OFF_W;
  localparam int unsigned WORD_BYTES   = 8;
  localparam int unsigned WORD_OFF_W   = 3;
  localparam int unsigned WORD_ADDR_W  = PA_W - WORD_OFF_W;
  localparam int unsigned VWORD_ADDR_W = XLEN - WORD_OFF_W;
  localparam int unsigned SETS         = 64;
  localparam int unsigned SET_W        = 6;
  localparam int unsigned WAYS         = 8;
  localparam int unsigned WAY_W        = 3;
  localparam int unsigned BANKS        = 8;
  localparam int unsigned BANK_W       = 3;
  localparam int unsigned TAG_W        = PA_W - PAGE_OFF_W;
  localparam int unsigned PLRU_W       = WAYS - 1;

  localparam int unsigned DISP_N       = 4;
  localparam int unsigned DISP_CNT_W   = 3;
  localparam int unsigned LP_N         = 2;
  localparam int unsigned LQ_N         = `LGH_LQ_N;
  localparam int unsigned LQ_IDX_W     = $clog2(LQ_N);
  localparam int unsigned SQ_N         = `LGH_SQ_N;
  localparam int unsigned SQ_IDX_W     = $clog2(SQ_N);
  localparam int unsigned SB_N         = `LGH_SB_N;
  localparam int unsigned SB_IDX_W     = $clog2(SB_N);
  localparam int unsigned MSHR_N       = `LGH_MSHR_N;
  localparam int unsigned MSHR_IDX_W   = $clog2(MSHR_N);
  localparam int unsigned MSHR_SEC_N   = 8;
  localparam int unsigned WB_N         = `LGH_WB_N;
  localparam int unsigned WB_IDX_W     = $clog2(WB_N);
  localparam int unsigned TLB_N        = `LGH_TLB_N;
  localparam int unsigned WALK_N       = 8;
  localparam int unsigned WALK_IDX_W   = 3;
  localparam int unsigned SNP_N        = 4;
  localparam int unsigned SNP_IDX_W    = 2;
  localparam int unsigned SSIT_N       = 1024;
  localparam int unsigned LFST_N       = 64;
  localparam int unsigned PF_STREAMS   = 16;

  localparam int unsigned BEAT_W       = 256;
  localparam int unsigned BEATS        = 2;
  localparam int unsigned LINE_DATA_W  = LINE_BYTES * 8;
  localparam int unsigned TXN_W        = 4;
  localparam int unsigned HOME_TAG_W   = 8;
  localparam int unsigned CREDIT_W     = 5;
  localparam int unsigned SNP_CREDITS  = SNP_N;
  localparam int unsigned RSPI_CREDITS = 8;

  localparam int unsigned LR_HOLD_CYCLES  = 32;
  localparam int unsigned DRAIN_STARVE    = 16;
  localparam int unsigned SNOOP_BOUND     = 48;

  localparam int unsigned REG_ADDR_W   = 8;
  localparam int unsigned REG_COUNT_W  = 32;

  localparam int unsigned ECC_DATA_CHK_W = 8;
  localparam int unsigned ECC_TAG_CHK_W  = 7;
  localparam int unsigned ECC_SYN_W      = 8;
  localparam int unsigned ECC_SRC_N      = 3;

  // --------------------------------------------------------------------------
  // Build options (default build)
  // --------------------------------------------------------------------------

  localparam bit STORE_SET_EN_DEFAULT = 1'b1;
  localparam bit PREFETCH_EN_DEFAULT  = 1'b1;
  localparam bit ECC_EN_DEFAULT       = 1'b1;
  localparam bit MISALIGN_EN_DEFAULT  = 1'b1;
  localparam bit STORE_PIPE2_EN_DEFAULT = 1'b1;

  // Store-address pipes of a build
  localparam int unsigned SP_MAX_N = 2;

  // --------------------------------------------------------------------------
  // Basic types
  // --------------------------------------------------------------------------

  typedef logic [ROB_ID_W-1:0]     rob_id_t;
  typedef logic [XLEN-1:0]         xlen_t;
  typedef logic [XLEN-1:0]         vaddr_t;
  typedef logic [PA_W-1:0]         paddr_t;
  typedef logic [LINE_W-1:0]       line_addr_t;
  typedef logic [WORD_ADDR_W-1:0]  word_addr_t;
  typedef logic [VWORD_ADDR_W-1:0] vword_addr_t;
  typedef logic [VPN_W-1:0]        vpn_t;
  typedef logic [PPN_W-1:0]        ppn_t;
  typedef logic [ASID_W-1:0]       asid_t;
  typedef logic [TAG_W-1:0]        tag_t;
  typedef logic [SET_W-1:0]        set_idx_t;
  typedef logic [WAY_W-1:0]        way_idx_t;
  typedef logic [BANK_W-1:0]       bank_idx_t;
  typedef logic [WORD_BYTES-1:0]   byte_mask_t;
  typedef logic [LINE_BYTES-1:0]   line_mask_t;
  typedef logic [LINE_DATA_W-1:0]  line_data_t;
  typedef logic [BEAT_W-1:0]       beat_data_t;
  typedef logic [MSHR_IDX_W-1:0]   mshr_idx_t;
  typedef logic [WB_IDX_W-1:0]     wb_idx_t;
  typedef logic [SB_IDX_W-1:0]     sb_idx_t;
  typedef logic [WALK_IDX_W-1:0]   walk_idx_t;
  typedef logic [SNP_IDX_W-1:0]    snp_idx_t;
  typedef logic [TXN_W-1:0]        txn_id_t;
  typedef logic [HOME_TAG_W-1:0]   home_tag_t;
  typedef logic [LQ_N-1:0]         lq_vec_t;
  typedef logic [DISP_PC_W-1:0]    disp_pc_t;
  typedef logic [REG_COUNT_W-1:0]  count_t;

  // Queue positions carry a wrap bit so a full queue differs from an empty one
  typedef struct packed {
    logic                wrap;
    logic [LQ_IDX_W-1:0] idx;
  } lq_pos_t;

  typedef struct packed {
    logic                wrap;
    logic [SQ_IDX_W-1:0] idx;
  } sq_pos_t;

  // --------------------------------------------------------------------------
  // Internal: way prediction
  // --------------------------------------------------------------------------

  localparam int unsigned UTAG_HASH_W = 8;

  typedef logic [UTAG_HASH_W-1:0] utag_hash_t;

  // Micro-tag of one way, also carried by every request that can cause a fill
  typedef struct packed {
    logic       valid;
    utag_hash_t hash;
  } utag_t;

  typedef utag_t [WAYS-1:0] set_utags_t;

  // Correction of a slow hit in LW, for its hit way
  typedef struct packed {
    logic       valid;
    lq_pos_t    lq;
    set_idx_t   set;
    way_idx_t   way;
    utag_hash_t hash;
  } wp_fix_t;

  // Install of a fill in U4, for the way being filled
  typedef struct packed {
    logic     valid;
    set_idx_t set;
    way_idx_t way;
    utag_t    utag;
  } wp_install_t;

  // Virtual tag VA[47:12] folded by XOR into eight bits
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic utag_hash_t utag_hash(vaddr_t va);
    logic [VA_W-1:PAGE_OFF_W] vtag;
    utag_hash_t              hash;
    vtag = va[VA_W-1:PAGE_OFF_W];
    hash = '0;
    for (int unsigned bit_idx = 0; bit_idx < VA_W - PAGE_OFF_W; bit_idx++) begin
      hash[bit_idx%UTAG_HASH_W] = hash[bit_idx%UTAG_HASH_W] ^ vtag[PAGE_OFF_W+bit_idx];
    end
    return hash;
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  // --------------------------------------------------------------------------
  // Enumerations
  // --------------------------------------------------------------------------

  typedef enum logic [2:0] {
    MOP_LOAD   = 3'd0,
    MOP_STORE  = 3'd1,
    MOP_AMO    = 3'd2,
    MOP_LR     = 3'd3,
    MOP_SC     = 3'd4,
    MOP_FENCE  = 3'd5,
    MOP_SFENCE = 3'd6,
    MOP_CASOP  = 3'd7
  } mem_op_e;

  typedef enum logic [3:0] {
    AMO_SWAP = 4'd0,
    AMO_ADD  = 4'd1,
    AMO_XOR  = 4'd2,
    AMO_AND  = 4'd3,
    AMO_OR   = 4'd4,
    AMO_MIN  = 4'd5,
    AMO_MAX  = 4'd6,
    AMO_MINU = 4'd7,
    AMO_MAXU = 4'd8,
    AMO_CAS  = 4'd9
  } amo_op_e;

  // Q is an AMOCAS.Q on 16 bytes and is never a load size
  typedef enum logic [2:0] {
    SIZE_B = 3'd0,
    SIZE_H = 3'd1,
    SIZE_W = 3'd2,
    SIZE_D = 3'd3,
    SIZE_Q = 3'd4
  } size_e;

  // Exception causes of the privileged specification
  typedef enum logic [3:0] {
    CAUSE_LD_MISALIGNED = 4'd4,
    CAUSE_LD_ACCESS     = 4'd5,
    CAUSE_ST_MISALIGNED = 4'd6,
    CAUSE_ST_ACCESS     = 4'd7,
    CAUSE_LD_PAGE       = 4'd13,
    CAUSE_ST_PAGE       = 4'd15
  } cause_e;

  typedef enum logic [1:0] {
    PRIV_U = 2'd0,
    PRIV_S = 2'd1,
    PRIV_M = 2'd3
  } priv_e;

  typedef enum logic [1:0] {
    PAGE_4K = 2'd0,
    PAGE_2M = 2'd1,
    PAGE_1G = 2'd2
  } page_size_e;

  typedef enum logic [1:0] {
    PTW_OK           = 2'd0,
    PTW_PAGE_FAULT   = 2'd1,
    PTW_ACCESS_FAULT = 2'd2
  } ptw_result_e;

  typedef enum logic [1:0] {
    COH_I = 2'd0,
    COH_S = 2'd1,
    COH_E = 2'd2,
    COH_M = 2'd3
  } coh_state_e;

  // Request channel; bit 2 selects the Put credit class
  typedef enum logic [2:0] {
    REQ_GETS    = 3'd0,
    REQ_GETM    = 3'd1,
    REQ_UPGRADE = 3'd2,
    REQ_PUTM    = 3'd4,
    REQ_PUTE    = 3'd5,
    REQ_PUTS    = 3'd6
  } req_msg_e;

  typedef enum logic [1:0] {
    SNP_INV     = 2'd0,
    SNP_FWDGETS = 2'd1,
    SNP_FWDGETM = 2'd2
  } snp_msg_e;

  typedef enum logic [1:0] {
    RSPI_DATA        = 2'd0,
    RSPI_UPGRADE_ACK = 2'd1,
    RSPI_PUT_ACK     = 2'd2
  } rspi_msg_e;

  typedef enum logic [2:0] {
    RSPO_INV_ACK    = 3'd0,
    RSPO_SNOOP_ACK  = 3'd1,
    RSPO_SNOOP_DATA = 3'd2,
    RSPO_COMP_ACK   = 3'd3,
    RSPO_WB_DATA    = 3'd4
  } rspo_msg_e;

  typedef enum logic [0:0] {
    REQ_CLS_GET = 1'b0,
    REQ_CLS_PUT = 1'b1
  } req_cls_e;

  typedef enum logic [1:0] {
    RSPO_CLS_SNOOP   = 2'd0,
    RSPO_CLS_COMPACK = 2'd1,
    RSPO_CLS_WB      = 2'd2
  } rspo_cls_e;

  localparam int unsigned REQ_CLS_N  = 2;
  localparam int unsigned RSPO_CLS_N = 3;

  // --------------------------------------------------------------------------
  // Core side
  // --------------------------------------------------------------------------

  // FENCE predecessor and successor sets, in instruction bit order
  typedef struct packed {
    logic i;
    logic o;
    logic r;
    logic w;
  } fence_set_t;

  typedef struct packed {
    logic [FENCE_FM_W-1:0] fm;
    fence_set_t            pred;
    fence_set_t            succ;
  } fence_t;

  typedef struct packed {
    fence_t   fence;
    logic     aq;
    logic     rl;
    mem_op_e  op;
    amo_op_e  amo;
    logic     sfence_va;
    logic     sfence_asid;
    rob_id_t  rob_id;
    disp_pc_t pc;
  } disp_t;

  typedef struct packed {
    lq_pos_t            lq;
    xlen_t              base;
    logic [IMM_W-1:0]   imm;
    size_e              size;
    logic               sign;
  } ld_issue_t;

  typedef struct packed {
    sq_pos_t          sq;
    xlen_t            base;
    logic [IMM_W-1:0] imm;
    size_e            size;
  } st_issue_t;

  typedef struct packed {
    sq_pos_t sq;
    xlen_t   data;
  } st_data_t;

  typedef struct packed {
    logic [DISP_CNT_W-1:0] ld_count;
    logic [DISP_CNT_W-1:0] st_count;
  } commit_t;

  // First flushed positions; they become the new tails
  typedef struct packed {
    lq_pos_t lq;
    sq_pos_t sq;
  } flush_t;

  typedef struct packed {
    logic   valid;
    cause_e cause;
    xlen_t  tval;
  } exc_t;

  typedef struct packed {
    rob_id_t rob_id;
    lq_pos_t lq;
    xlen_t   data;
    exc_t    exc;
  } ld_result_t;

  typedef struct packed {
    rob_id_t rob_id;
    sq_pos_t sq;
    exc_t    exc;
  } st_done_t;

  typedef struct packed {
    rob_id_t rob_id;
    sq_pos_t sq;
    xlen_t   data;
    exc_t    exc;
    logic    refetch;
  } ord_done_t;

  typedef struct packed {
    rob_id_t rob_id;
    lq_pos_t lq;
  } squash_t;

  typedef struct packed {
    logic  rvwmo;
    priv_e priv;
    logic  sum;
    logic  mxr;
    logic  sv48;
    asid_t asid;
  } ctx_t;

  // --------------------------------------------------------------------------
  // Walker port
  // --------------------------------------------------------------------------

  typedef struct packed {
    logic d;
    logic a;
    logic g;
    logic u;
    logic x;
    logic w;
    logic r;
  } pte_perm_t;

  typedef struct packed {
    walk_idx_t slot;
    vpn_t      vpn;
    asid_t     asid;
  } ptw_req_t;

  typedef struct packed {
    walk_idx_t   slot;
    ptw_result_e result;
    page_size_e  size;
    ppn_t        ppn;
    pte_perm_t   perm;
  } ptw_rsp_t;

  // --------------------------------------------------------------------------
  // Register port
  // --------------------------------------------------------------------------

  typedef struct packed {
    logic                  write;
    logic [REG_ADDR_W-1:0] addr;
    xlen_t                 wdata;
  } reg_req_t;

  typedef struct packed {
    xlen_t rdata;
    logic  error;
  } reg_rsp_t;

  localparam logic [REG_ADDR_W-1:0] REG_FEATURE      = 8'h00;
  localparam logic [REG_ADDR_W-1:0] REG_CONTROL      = 8'h08;
  localparam logic [REG_ADDR_W-1:0] REG_ECC_STATUS   = 8'h10;
  localparam logic [REG_ADDR_W-1:0] REG_ECC_ADDR     = 8'h18;
  localparam logic [REG_ADDR_W-1:0] REG_ECC_INJECT   = 8'h20;
  localparam logic [REG_ADDR_W-1:0] REG_ECC_COUNT    = 8'h28;
  localparam logic [REG_ADDR_W-1:0] REG_ECC_UCOUNT   = 8'h30;
  localparam logic [REG_ADDR_W-1:0] REG_ECC_INFO     = 8'h38;
  localparam logic [REG_ADDR_W-1:0] REG_ECC_FLIP     = 8'h40;
  localparam logic [REG_ADDR_W-1:0] REG_SSP_INTERVAL = 8'h48;
  localparam logic [REG_ADDR_W-1:0] REG_SSP_WAITS    = 8'h50;
  localparam logic [REG_ADDR_W-1:0] REG_SSP_VIOL     = 8'h58;
  localparam logic [REG_ADDR_W-1:0] REG_PF_CONFIG    = 8'h60;
  localparam logic [REG_ADDR_W-1:0] REG_PF_ISSUED    = 8'h68;
  localparam logic [REG_ADDR_W-1:0] REG_PF_DROPPED   = 8'h70;
  localparam logic [REG_ADDR_W-1:0] REG_PF_USEFUL    = 8'h78;
  localparam logic [REG_ADDR_W-1:0] REG_MODEL        = 8'h80;
  localparam logic [REG_ADDR_W-1:0] REG_WP_SLOW      = 8'h88;

  localparam logic [31:0] FEATURE_ID = 32'h4c47_4831;

  localparam logic [REG_COUNT_W-1:0] SSP_INTERVAL_RESET = 32'h0010_0000;
  localparam logic [3:0]         PF_DISTANCE_RESET  = 4'd4;
  localparam logic [2:0]         PF_DEGREE_RESET    = 3'd2;

  typedef struct packed {
    logic wp_off;
    logic irq_en;
    logic scrub_en;
    logic predictor_en;
    logic prefetch_en;
  } ctrl_t;

  typedef enum logic [1:0] {
    ECC_ARR_DATA    = 2'd0,
    ECC_ARR_TAG_UP  = 2'd1,
    ECC_ARR_TAG_LP0 = 2'd2,
    ECC_ARR_TAG_LP1 = 2'd3
  } ecc_array_e;

  // Armed injection, applied to the next write of the selected array
  typedef struct packed {
    logic                      arm;
    ecc_array_e                array;
    logic [ECC_DATA_CHK_W-1:0] check_flip;
    logic [XLEN-1:0]           flip;
  } ecc_inject_t;

  // One error report a cycle from each source (update pipe, load pipe 0, 1)
  typedef struct packed {
    logic                 corrected;
    logic                 uncorrectable;
    logic                 tag;
    logic                 poisoned;
    ecc_array_e           array;
    way_idx_t             way;
    logic [ECC_SYN_W-1:0] syndrome;
    paddr_t               addr;
  } ecc_event_t;

  typedef struct packed {
    count_t interval;
  } ssp_cfg_t;

  typedef struct packed {
    logic [1:0] waits;
    logic [1:0] violations;
  } ssp_stat_t;

  typedef struct packed {
    logic [3:0] distance;
    logic [2:0] degree;
  } pf_cfg_t;

  typedef struct packed {
    logic [1:0] issued;
    logic [1:0] dropped;
    logic [2:0] useful;
  } pf_stat_t;

  // --------------------------------------------------------------------------
  // Coherence port
  // --------------------------------------------------------------------------

  typedef struct packed {
    req_msg_e   msg;
    line_addr_t line;
    txn_id_t    txn;
  } home_req_t;

  typedef struct packed {
    snp_msg_e   msg;
    line_addr_t line;
    home_tag_t  tag;
  } home_snp_t;

  typedef struct packed {
    rspi_msg_e  msg;
    txn_id_t    txn;
    coh_state_e grant;
    logic       beat;
    logic       poison;
    beat_data_t data;
  } home_rspi_t;

  typedef struct packed {
    rspo_msg_e  msg;
    line_addr_t line;
    home_tag_t  tag;
    logic       beat;
    logic       dirty;
    logic       poison;
    beat_data_t data;
  } home_rspo_t;

  // --------------------------------------------------------------------------
  // Internal: translation
  // --------------------------------------------------------------------------

  // A translation held by a queue entry after a walk, checked again at replay
  typedef struct packed {
    logic        valid;
    ptw_result_e result;
    page_size_e  size;
    ppn_t        ppn;
    pte_perm_t   perm;
  } xlat_t;

  typedef struct packed {
    logic   valid;
    vaddr_t va;
    logic   store;
  } tlb_lookup_t;

  typedef struct packed {
    logic       hit;
    logic       miss;
    paddr_t     pa;
    exc_t       exc;
  } tlb_result_t;

  typedef struct packed {
    logic valid;
    vpn_t vpn;
  } tlb_miss_t;

  typedef struct packed {
    logic      granted;
    walk_idx_t slot;
  } tlb_miss_rsp_t;

  // Walker response broadcast to parked queue entries
  typedef struct packed {
    logic      valid;
    walk_idx_t slot;
    xlat_t     xlat;
  } tlb_wake_t;

  typedef struct packed {
    logic  valid;
    logic  all_va;
    logic  all_asid;
    vpn_t  vpn;
    asid_t asid;
  } sfence_req_t;

  // --------------------------------------------------------------------------
  // Internal: load pipes
  // --------------------------------------------------------------------------

  typedef enum logic [3:0] {
    WAKE_NEXT       = 4'd0,
    WAKE_WALK       = 4'd1,
    WAKE_FILL       = 4'd2,
    WAKE_MSHR_FREE  = 4'd3,
    WAKE_STORE_DATA = 4'd4,
    WAKE_STORE_ADDR = 4'd5,
    WAKE_DRAIN      = 4'd6,
    WAKE_SCRUB      = 4'd7,
    WAKE_ORDER      = 4'd8
  } wake_e;

  typedef enum logic [1:0] {
    LDO_DONE  = 2'd0,
    LDO_FAULT = 2'd1,
    LDO_PARK  = 2'd2
  } ld_outcome_e;

  // Bank read request in LA
  typedef struct packed {
    logic      valid;
    set_idx_t  set;
    bank_idx_t bank;
    lq_pos_t   lq;
  } lp_dc_req_t;

  // Array read data in LT
  typedef struct packed {
    logic [WAYS-1:0][TAG_W-1:0] tag;
    logic [WAYS-1:0][1:0]       state;
    logic [WAYS-1:0][XLEN-1:0]  data;
    logic                       collide;
    logic [WAYS-1:0][ECC_TAG_CHK_W-1:0]  tag_check;
    logic [WAYS-1:0][ECC_DATA_CHK_W-1:0] data_check;
    logic [WAYS-1:0]                     poison;
  } dc_lp_rd_t;

  // Per-load record read from the load queue in LA
  typedef struct packed {
    rob_id_t rob_id;
    sq_pos_t sq_older;
  } lq_info_t;

  // Replay from the load queue, presented in LA
  typedef struct packed {
    logic      valid;
    lq_pos_t   lq;
    sq_pos_t   sq_older;
    vaddr_t    va;
    size_e     size;
    logic      sign;
    xlat_t     xlat;
    logic      fill;
    mshr_idx_t mshr;
    logic      second;
    xlen_t     held_data;
  } lq_replay_t;

  // Load leaving LW
  typedef struct packed {
    logic        valid;
    lq_pos_t     lq;
    ld_outcome_e outcome;
    wake_e       wake;
    logic [5:0]  wake_tag;
    vaddr_t      va;
    size_e       size;
    logic        sign;
    logic        pa_valid;
    paddr_t      pa;
    xlat_t       xlat;
    logic        inv_hit;
    logic        viol_hit;
    byte_mask_t  pass_mask;
    logic        split;
    logic        second;
    logic        half_done;
    xlen_t       held_data;
  } lp_lq_wb_t;

  // Load state carried from stage to stage in a load pipe
  typedef struct packed {
    lq_pos_t    lq;
    rob_id_t    rob_id;
    sq_pos_t    sq_older;
    vaddr_t     va;
    size_e      size;
    logic       sign;
    byte_mask_t mask;
    xlat_t      xlat;
    logic       fill;
    mshr_idx_t  mshr;
    exc_t       exc;
    logic       park;
    wake_e      wake;
    logic [5:0] wake_tag;
    vaddr_t     load_va;
    logic       split;
    logic       second;
    logic       cross_page;
    byte_mask_t held_mask;
    xlen_t      held_data;
  } ld_ctl_t;

  // Forwarding search in LT, on virtual addresses
  typedef struct packed {
    logic        valid;
    lq_pos_t     lq;
    sq_pos_t     sq_older;
    vword_addr_t va;
    byte_mask_t  mask;
  } lp_fwd_lt_t;

  // Forwarding confirm in LM, on physical addresses
  typedef struct packed {
    logic       valid;
    word_addr_t pa;
  } lp_fwd_lm_t;

  typedef struct packed {
    byte_mask_t mask;
    xlen_t      data;
    logic       replay;
    wake_e      wake;
    logic [5:0] wake_tag;
  } fwd_rsp_t;

  // Line lookup in LM and allocation in LW
  typedef struct packed {
    logic       valid;
    line_addr_t line;
    lq_pos_t    lq;
    utag_t      utag;
  } lp_mshr_req_t;

  typedef struct packed {
    logic      accepted;
    logic      full;
    mshr_idx_t mshr;
  } mshr_lp_rsp_t;

  typedef struct packed {
    logic      valid;
    mshr_idx_t mshr;
    bank_idx_t bank;
  } lp_fill_rd_t;

  localparam logic [5:0] WAKE_TAG_ANY = 6'h3f;

  // --------------------------------------------------------------------------
  // Internal: store pipe and queues
  // --------------------------------------------------------------------------

  typedef struct packed {
    rob_id_t rob_id;
    lq_pos_t lq_younger;
    mem_op_e op;
  } sq_info_t;

  typedef struct packed {
    logic    valid;
    sq_pos_t sq;
    vaddr_t  va;
    size_e   size;
    xlat_t   xlat;
    logic    second;
    paddr_t  first_pa;
  } sq_replay_t;

  // Store address written into the SQ in SM
  typedef struct packed {
    logic       valid;
    sq_pos_t    sq;
    vaddr_t     va;
    paddr_t     pa;
    size_e      size;
    byte_mask_t mask;
    exc_t       exc;
    logic       park;
    logic       hold;  // parked for an older store of its set, with park set
    walk_idx_t  walk;
    logic       split;
    logic       second;
    logic       second_pending;
    word_addr_t second_pa;
    byte_mask_t second_mask;
  } sp_sq_wr_t;

  // Store in SM, seen by loads in LT
  typedef struct packed {
    logic        valid;
    sq_pos_t     sq;
    vword_addr_t va;
    byte_mask_t  mask;
    vword_addr_t second_va;
    byte_mask_t  second_mask;
  } sp_bypass_t;

  // Store in SM searching younger executed loads
  typedef struct packed {
    logic       valid;
    sq_pos_t    sq;
    lq_pos_t    lq_younger;
    word_addr_t pa;
    byte_mask_t mask;
    word_addr_t second_pa;
    byte_mask_t second_mask;
  } sp_viol_t;

  // Senior store moving from the SQ to the SB. With pair set the entry
  // behind the head leaves in the same cycle, in the same line, and its bytes
  // win where the two overlap.
  typedef struct packed {
    word_addr_t  pa;
    vword_addr_t va;
    byte_mask_t  mask;
    xlen_t       data;
    logic        pair;
    word_addr_t  pair_pa;
    vword_addr_t pair_va;
    byte_mask_t  pair_mask;
    xlen_t       pair_data;
  } sq_sb_t;

  // Oldest incomplete FENCE, AMO, LR or SC, for the oldest-load exemption
  typedef struct packed {
    logic    valid;
    sq_pos_t sq;
  } sq_order_t;

  // Oldest incomplete operation that orders younger loads in RVWMO mode
  typedef struct packed {
    logic    valid;
    sq_pos_t sq;
  } sq_rd_order_t;

  // Atomic at the SQ head, committed and with the SB empty
  typedef struct packed {
    sq_pos_t sq;
    rob_id_t rob_id;
    mem_op_e op;
    amo_op_e amo;
    size_e   size;
    paddr_t  pa;
    xlen_t   data;
    utag_t   utag;
  } sq_amo_t;

  // SQ entry fields written at dispatch. An AMOCAS counts the operand
  // entries that follow it.
  typedef struct packed {
    mem_op_e    op;
    amo_op_e    amo;
    logic [1:0] opnd_count;
    logic       sfence_va;
    logic       sfence_asid;
    rob_id_t    rob_id;
    lq_pos_t    lq_younger;
  } sq_ctrl_t;

  // Registered copy of the SQ head entry
  typedef struct packed {
    logic        valid;
    mem_op_e     op;
    amo_op_e     amo;
    logic [1:0]  opnd_count;
    logic        sfence_va;
    logic        sfence_asid;
    rob_id_t     rob_id;
    logic        addr_valid;
    logic        data_valid;
    logic        faulted;
    logic        split;
    size_e       size;
    paddr_t      pa;
    vword_addr_t va;
    vword_addr_t next_va;
    byte_mask_t  mask;
    word_addr_t  second_pa;
    byte_mask_t  second_mask;
    xlen_t       data;
  } sq_head_t;

  // Operand entry data of an AMOCAS group, one entry a cycle. Slot 0 is the
  // compare value for B to D, and swap high, compare low and compare high
  // take slots 0 to 2 for Q.
  typedef struct packed {
    logic [1:0] slot;
    xlen_t      data;
  } sq_amo_opnd_t;

  // The high doubleword is the loaded value of an AMOCAS.Q
  typedef struct packed {
    sq_pos_t sq;
    xlen_t   data;
    xlen_t   data_hi;
    exc_t    exc;
  } amo_sq_done_t;

  // --------------------------------------------------------------------------
  // Internal: store buffer, update pipe and cache arrays
  // --------------------------------------------------------------------------

  typedef struct packed {
    sb_idx_t    idx;
    line_addr_t line;
    line_mask_t mask;
    line_data_t data;
  } sb_drain_t;

  typedef struct packed {
    logic    valid;
    sb_idx_t idx;
    logic    shared;
  } up_sb_fail_t;

  typedef struct packed {
    logic    valid;
    sb_idx_t idx;
  } up_sb_done_t;

  typedef struct packed {
    line_addr_t line;
    logic       upgrade;
    logic       head;
    utag_t      utag;
  } sb_mshr_req_t;

  typedef struct packed {
    logic valid;
    line_addr_t line;
  } line_event_t;

  // Way lost to an uncorrectable tag, known by its set alone
  typedef struct packed {
    logic     valid;
    set_idx_t set;
  } set_event_t;

  // Install of a granted line
  typedef struct packed {
    mshr_idx_t  mshr;
    line_addr_t line;
    coh_state_e grant;
    logic       upgrade;
    logic       poison;
    logic       sb_head;
    logic       amo;
    line_data_t data;
    utag_t      utag;
  } mshr_install_t;

  typedef struct packed {
    logic       valid;
    mshr_idx_t  mshr;
    line_addr_t line;
  } mshr_event_t;

  // Store written into a line whose fill buffer still has readers
  typedef struct packed {
    logic       valid;
    line_addr_t line;
    line_mask_t mask;
    line_data_t data;
  } fill_update_t;

  // Snoop from the snoop buffer into U0
  typedef struct packed {
    snp_idx_t   idx;
    snp_msg_e   msg;
    line_addr_t line;
  } coh_snp_t;

  // Snoop answer from U5
  typedef struct packed {
    logic       valid;
    snp_idx_t   idx;
    rspo_msg_e  msg;
    logic       dirty;
    logic       poison;
    logic       from_wb;
    wb_idx_t    wb;
    line_data_t data;
  } up_snp_rsp_t;

  // Resources reserved in U0
  typedef struct packed {
    logic wb;
    logic put;
    logic compack;
  } up_reserve_t;

  typedef struct packed {
    logic    granted;
    wb_idx_t wb;
  } coh_reserve_t;

  // Eviction written to the writeback buffer in U4
  typedef struct packed {
    logic       valid;
    wb_idx_t    wb;
    line_addr_t line;
    coh_state_e state;
    logic       poison;
    line_data_t data;
  } up_evict_t;

  typedef struct packed {
    logic       hit;
    wb_idx_t    wb;
  } wb_match_t;

  typedef struct packed {
    logic    valid;
    wb_idx_t wb;
  } wb_release_t;

  typedef enum logic [1:0] {
    ATOM_AMO = 2'd0,
    ATOM_LR  = 2'd1,
    ATOM_SC  = 2'd2
  } atom_kind_e;

  // Swap and compare values; the high doublewords are read for Q alone
  typedef struct packed {
    atom_kind_e kind;
    amo_op_e    amo;
    size_e      size;
    paddr_t     pa;
    xlen_t      data;
    xlen_t      data_hi;
    xlen_t      cmp;
    xlen_t      cmp_hi;
  } amo_up_req_t;

  typedef struct packed {
    logic  valid;
    logic  performed;
    logic  shared;
    xlen_t data;
    xlen_t data_hi;
    logic  poison;
  } up_amo_rsp_t;

  // Line held against snoops by an AMO or an LR reservation
  typedef struct packed {
    logic       valid;
    line_addr_t line;
    logic       lr;
  } amo_hold_t;

  // Update-pipe array write, built in U3 and performed in U4
  typedef struct packed {
    logic            valid;
    set_idx_t        set;
    way_idx_t        way;
    logic            tag_we;
    tag_t            tag;
    logic            state_we;
    coh_state_e      state;
    line_mask_t      data_we;
    line_data_t      data;
    logic            poison_we;
    logic            poison;
    logic [WAYS-1:0] lost;
  } up_dc_wr_t;

  typedef struct packed {
    logic       valid;
    set_idx_t   set;
    logic [BANKS-1:0] banks;
  } up_dc_rd_t;

  typedef struct packed {
    logic     valid;
    set_idx_t set;
    way_idx_t way;
  } plru_touch_t;

  typedef struct packed {
    logic     valid;
    set_idx_t set;
  } up_tag_rd_t;

  typedef struct packed {
    logic [WAYS-1:0][TAG_W-1:0] tag;
    logic [WAYS-1:0][1:0]       state;
    logic [PLRU_W-1:0]          plru;
    logic [WAYS-1:0][ECC_TAG_CHK_W-1:0] check;
    logic [WAYS-1:0]                    poison;
  } dc_up_tag_t;

  // Lines with an Upgrade outstanding, barred from eviction
  typedef struct packed {
    logic [MSHR_N-1:0]             valid;
    logic [MSHR_N-1:0][LINE_W-1:0] line;
  } mshr_barred_t;

  // Writeback buffer contents, searched by every requester
  typedef struct packed {
    logic [WB_N-1:0]             valid;
    logic [WB_N-1:0][LINE_W-1:0] line;
  } wb_lines_t;

  // --------------------------------------------------------------------------
  // Internal: ECC
  // --------------------------------------------------------------------------

  localparam int unsigned ECC_TAG_CW_W = TAG_W + ECC_TAG_CHK_W;
  localparam int unsigned SCRUB_N      = 4;

  typedef logic [ECC_TAG_CHK_W-1:0]               tag_check_t;
  typedef logic [ECC_DATA_CHK_W-1:0]              word_check_t;
  typedef logic [BANKS-1:0][ECC_DATA_CHK_W-1:0]   line_check_t;
  typedef logic [WAYS-1:0][ECC_TAG_CHK_W-1:0]     way_tag_check_t;
  typedef logic [WAYS-1:0][ECC_DATA_CHK_W-1:0]    way_data_check_t;
  typedef logic [ECC_SYN_W-1:0]                   ecc_syn_t;
  typedef logic [WAYS-1:0][ECC_SYN_W-1:0]         way_syn_t;
  typedef logic [BANKS-1:0][ECC_SYN_W-1:0]        bank_syn_t;
  typedef logic [BANKS-1:0]                       bank_mask_t;

  // --------------------------------------------------------------------------
  // Internal: cache array write copies
  // --------------------------------------------------------------------------

  // Write of one data bank, encoded and with any injection applied
  typedef struct packed {
    logic [WAYS-1:0]                   way_we;
    logic [WAYS-1:0][WORD_BYTES-1:0]   byte_we;
    set_idx_t                          set;
    xlen_t                             data;
    word_check_t                       check;
  } dc_bank_wr_t;

  // Write of one tag copy. The way enables are held apart, one copy for each
  // group of mask bits.
  localparam int unsigned DC_TAG_MASK_GROUPS = 4;

  typedef struct packed {
    logic       we;
    set_idx_t   set;
    tag_t       tag;
    tag_check_t check;
  } dc_tag_wr_t;

  typedef logic [DC_TAG_MASK_GROUPS-1:0][WAYS-1:0] dc_tag_mask_t;

  // State and poison write of one way
  typedef struct packed {
    logic       state_we;
    logic       poison_we;
    set_idx_t   set;
    coh_state_e state;
    logic       poison;
  } dc_state_wr_t;

  // Rows written, as seen by one load pipe's collide check
  typedef struct packed {
    logic [BANKS-1:0] banks;
    set_idx_t         set;
  } dc_wr_row_t;

  // Scrub of one way, asked for by a load pipe or the update pipe
  typedef struct packed {
    logic                 valid;
    set_idx_t             set;
    way_idx_t             way;
    logic                 tag_error;
    ecc_array_e           array;
    ecc_syn_t             syndrome;
  } scrub_req_t;

  // Hamming check bits needed for a data width, parity bit excluded
  function automatic int unsigned ecc_hamming_w(int unsigned data_w);
    int unsigned width;
    width = 1;
    while ((1 << width) < data_w + width + 1) width++;
    return width;
  endfunction

  // Codeword position of a data bit: the positions that are not powers of two
  function automatic int unsigned ecc_position(int unsigned data_bit);
    int unsigned position;
    int unsigned count;
    position = 2;
    count    = 0;
    while (count <= data_bit) begin
      position++;
      if ((position & (position - 1)) != 0) count++;
    end
    return position;
  endfunction

  // Uncorrectable class of a syndrome, for a code using positions 1 to last_pos
  function automatic logic ecc_uncorrectable(ecc_syn_t syndrome, int unsigned last_pos);
    logic [ECC_SYN_W-2:0] position;
    position = syndrome[ECC_SYN_W-2:0];
    return syndrome[ECC_SYN_W-1] ? (32'(position) > last_pos) : (position != '0);
  endfunction

  // --------------------------------------------------------------------------
  // Internal: update-pipe stages
  // --------------------------------------------------------------------------

  typedef enum logic [2:0] {
    KIND_SNOOP    = 3'd0,
    KIND_ATOM     = 3'd1,
    KIND_INSTALL  = 3'd2,
    KIND_DRAIN    = 3'd3,
    KIND_SCRUB    = 3'd4,
    KIND_PREFETCH = 3'd5
  } up_kind_e;

  // Operation carried from U1 to U3
  typedef struct packed {
    logic        valid;
    up_kind_e    kind;
    line_addr_t  line;
    snp_idx_t    snp_idx;
    snp_msg_e    snp_msg;
    mshr_idx_t   mshr;
    coh_state_e  grant;
    logic        upgrade;
    logic        poison;
    logic        wb_held;
    wb_idx_t     wb;
    logic        head_store;
    logic        atom;
    logic        atom_answer;
    logic        pf_probe;
    logic        pf_write;
    amo_up_req_t req;
    sb_idx_t     sb_idx;
    line_mask_t  store_mask;
    line_data_t  data;
    bank_mask_t  rd_banks;
    scrub_req_t  scrub;
    utag_t       utag;
  } up_op_t;

  // U1 decision carried to U3
  typedef struct packed {
    logic            hit;
    way_idx_t        way;
    coh_state_e      state;
    logic            evict;
    tag_t            victim_tag;
    coh_state_e      victim_state;
    logic            perform;
    tag_t            tag;
    logic            poison;
    logic            tag_error;
    logic            tag_bad;
    ecc_syn_t        tag_syndrome;
    logic            other_error;
    way_idx_t        other_way;
    logic [WAYS-1:0] lost;
    way_idx_t        lost_way;
    tag_t            lost_tag;
    ecc_syn_t        lost_syndrome;
  } up_look_t;

  // Data check of U2, registered for U3. The high word is the second
  // doubleword of an AMOCAS.Q.
  typedef struct packed {
    line_data_t       rdata;
    xlen_t            word;
    xlen_t            word_hi;
    logic [BANKS-1:0] fix;
    logic [BANKS-1:0] bad;
    bank_syn_t        syndrome;
  } up_check_t;

  // U4 controls built in U3
  typedef struct packed {
    logic       valid;
    wb_idx_t    wb;
    line_addr_t line;
    coh_state_e state;
    logic       poison;
  } up_evict_ctl_t;

  typedef struct packed {
    logic       valid;
    line_addr_t line;
    line_mask_t mask;
  } up_fill_ctl_t;

  typedef struct packed {
    logic      valid;
    snp_idx_t  idx;
    rspo_msg_e msg;
    logic      dirty;
    logic      from_wb;
    wb_idx_t   wb;
    logic      poison;
  } up_snp_ctl_t;

  typedef struct packed {
    logic          valid;
    set_idx_t      set;
    up_dc_wr_t     wr;
    up_evict_ctl_t evict;
    line_event_t   inv;
    set_event_t    lost;
    mshr_event_t   installed;
    up_sb_done_t   sb_done;
    up_fill_ctl_t  fill;
    plru_touch_t   touch;
    up_snp_ctl_t   snp;
    up_amo_rsp_t   amo;
    ecc_event_t    ecc;
    scrub_req_t    scrub_req;
    logic          scrub_done;
  } up_u4_t;

  // --------------------------------------------------------------------------
  // Internal: misaligned split
  // --------------------------------------------------------------------------

  // Each function keeps only its own half of a double-width value
  /* verilator lint_off UNUSEDSIGNAL */

  // Bytes of an access, as a mask over its own word and the next one
  function automatic logic [2*WORD_BYTES-1:0] span_mask(size_e size,
                                                        logic [WORD_OFF_W-1:0] offset);
    logic [2*WORD_BYTES-1:0] base_mask;
    case (size)
      SIZE_B:  base_mask = 16'h0001;
      SIZE_H:  base_mask = 16'h0003;
      SIZE_W:  base_mask = 16'h000f;
      default: base_mask = 16'h00ff;
    endcase
    return base_mask << offset;
  endfunction

  function automatic byte_mask_t second_mask(size_e size, logic [WORD_OFF_W-1:0] offset);
    logic [2*WORD_BYTES-1:0] span;
    span = span_mask(size, offset);
    return span[2*WORD_BYTES-1:WORD_BYTES];
  endfunction

  function automatic logic crosses_word(size_e size, logic [WORD_OFF_W-1:0] offset);
    return |second_mask(size, offset);
  endfunction

  // Byte i of a store goes to lane (offset + i) mod 8, so one word holds the
  // bytes of both halves in the lanes of their addresses.
  function automatic xlen_t lanes_from_value(xlen_t value, logic [WORD_OFF_W-1:0] offset);
    logic [2*XLEN-1:0] doubled;
    doubled = {value, value} << {offset, 3'b000};
    return doubled[2*XLEN-1:XLEN];
  endfunction

  function automatic xlen_t value_from_lanes(xlen_t lanes, logic [WORD_OFF_W-1:0] offset);
    logic [2*XLEN-1:0] doubled;
    doubled = {lanes, lanes} >> {offset, 3'b000};
    return doubled[XLEN-1:0];
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  // --------------------------------------------------------------------------
  // Internal: store-set predictor
  // --------------------------------------------------------------------------

  localparam int unsigned SSIT_IDX_W   = 10;
  localparam int unsigned SSID_W       = 6;
  localparam int unsigned SSIT_ROWS    = 64;
  localparam int unsigned SSIT_ROW_W   = 6;
  localparam int unsigned SSIT_LANES   = 16;
  localparam int unsigned SSIT_LANE_W  = 4;
  localparam int unsigned SSIT_ENTRY_W = SSID_W + 1;

  typedef logic [SSIT_IDX_W-1:0] ssit_idx_t;
  typedef logic [SSID_W-1:0]     ssid_t;

  typedef struct packed {
    logic  valid;
    ssid_t ssid;
  } ssit_entry_t;

  // Row write to every SSIT copy, by the sweep or by training. Every lane
  // written takes the same entry.
  typedef struct packed {
    logic                  valid;
    logic [SSIT_ROW_W-1:0] row;
    logic [SSIT_LANES-1:0] lanes;
    ssit_entry_t           entry;
  } ssit_wr_t;

  // Predicted store a load waits for
  typedef struct packed {
    logic    valid;
    sq_pos_t sq;
  } ssp_wait_t;

  // Store-to-load ordering violation chosen for training
  typedef struct packed {
    logic    valid;
    lq_pos_t lq;
    sq_pos_t sq;
  } ssp_viol_t;

  // Index folds PC bits 16:11 onto bits 10:1
  function automatic ssit_idx_t ssit_index(disp_pc_t pc);
    return pc[SSIT_IDX_W-1:0] ^ ssit_idx_t'(pc[DISP_PC_W-1:SSIT_IDX_W]);
  endfunction

  // --------------------------------------------------------------------------
  // Internal: prefetcher and ownership probes
  // --------------------------------------------------------------------------

  // Probes look past the head by at most this many entries, and a small
  // store buffer must not wrap round to the head
  localparam int unsigned SB_PROBE_N       = (SB_N > 8) ? 8 : SB_N - 1;
  localparam int unsigned PF_USEFUL_N      = 16;
  localparam int unsigned PF_GET_CREDITS   = 2;

  // Free MSHRs that a prefetch, probe or non-head request needs. Both load
  // pipes and the SB head can still allocate after it, and with four MSHRs
  // one load pipe and the SB head.
  localparam int unsigned PF_MSHR_FREE     = (MSHR_N > 4) ? 4 : MSHR_N - 1;

  // Load pipes first, then the store pipes of the largest build
  localparam int unsigned PF_ACCESS_N      = LP_N + SP_MAX_N;
  localparam int unsigned PF_PAGE_LINES_W  = PAGE_OFF_W - LINE_OFF_W;

  // Demand access that trains the prefetcher
  typedef struct packed {
    logic       valid;
    logic       store;
    line_addr_t line;
    utag_t      utag;
  } pf_access_t;

  // Prefetch or probe offered to the update pipe
  typedef struct packed {
    line_addr_t line;
    logic       write;
    utag_t      utag;
  } pf_req_t;

  // Prefetch or probe in U2; ask is set when the lookup needs a transaction
  typedef struct packed {
    logic       valid;
    logic       probe;
    logic       ask;
    req_msg_e   msg;
    line_addr_t line;
    utag_t      utag;
  } pf_mshr_req_t;

  // --------------------------------------------------------------------------
  // Helpers
  // --------------------------------------------------------------------------

  // Position a is older than b, where b may be a limit such as a tail. The
  // same index with opposite wrap bits is a full queue, so a counts as older.
  function automatic logic lq_older(lq_pos_t a, lq_pos_t b);
    return (a.wrap == b.wrap) ? (a.idx < b.idx) : (a.idx >= b.idx);
  endfunction

  function automatic logic sq_older(sq_pos_t a, sq_pos_t b);
    return (a.wrap == b.wrap) ? (a.idx < b.idx) : (a.idx >= b.idx);
  endfunction

  // Wake tag of an SQ entry
  function automatic logic [5:0] sq_wake_tag(logic [SQ_IDX_W-1:0] idx);
    logic [5:0] tag;
    tag               = '0;
    tag[SQ_IDX_W-1:0] = idx;
    return tag;
  endfunction

  // SQ operation that younger loads may not pass in RVWMO mode while it is
  // incomplete: a FENCE whose successor set holds reads (FENCE.TSO counts as
  // FENCE rw,rw), or an AMO, LR or SC with aq
  function automatic logic orders_reads(mem_op_e op, logic succ_r, logic [FENCE_FM_W-1:0] fm,
                                         logic aq);
    case (op)
      MOP_FENCE:               return succ_r | (fm == FENCE_FM_TSO);
      MOP_AMO, MOP_LR, MOP_SC: return aq;
      default:                 return 1'b0;
    endcase
  endfunction

  function automatic byte_mask_t size_mask(size_e size, logic [WORD_OFF_W-1:0] offset);
    byte_mask_t base_mask;
    case (size)
      SIZE_B:  base_mask = 8'h01;
      SIZE_H:  base_mask = 8'h03;
      SIZE_W:  base_mask = 8'h0f;
      default: base_mask = 8'hff;
    endcase
    return base_mask << offset;
  endfunction

  function automatic logic misaligned(size_e size, logic [WORD_OFF_W-1:0] offset);
    case (size)
      SIZE_B:  return 1'b0;
      SIZE_H:  return offset[0];
      SIZE_W:  return |offset[1:0];
      default: return |offset;
    endcase
  endfunction

  // Callers pass whole records, and the fields a check does not need stay unused
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic paddr_t compose_pa(ppn_t ppn, page_size_e size, vaddr_t va);
    paddr_t pa;
    pa = {ppn, va[PAGE_OFF_W-1:0]};
    if (size == PAGE_2M || size == PAGE_1G) pa[20:12] = va[20:12];
    if (size == PAGE_1G) pa[29:21] = va[29:21];
    return pa;
  endfunction

  // Permission check of a leaf; returns the fault, or valid clear
  function automatic exc_t perm_check(pte_perm_t perm, logic store, ctx_t ctx, vaddr_t va);
    exc_t exc;
    logic readable;
    exc.valid = 1'b0;
    exc.cause = store ? CAUSE_ST_PAGE : CAUSE_LD_PAGE;
    exc.tval  = va;
    readable  = perm.r | (ctx.mxr & perm.x);
    if (!perm.a) exc.valid = 1'b1;
    if (!readable) exc.valid = 1'b1;
    if (store && (!perm.w || !perm.d)) exc.valid = 1'b1;
    if (ctx.priv == PRIV_U && !perm.u) exc.valid = 1'b1;
    if (ctx.priv == PRIV_S && perm.u && !ctx.sum) exc.valid = 1'b1;
    return exc;
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

endpackage
/* verilator lint_on UNUSEDPARAM */
