// ----------------------------------------------------------------------------
// lgh_update_pipe.sv
// In-order pipe that writes L1 tags, state and data
// ----------------------------------------------------------------------------

module lgh_update_pipe
  import lgh_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    // Snoops
    input  logic        coh_up_snp_valid_i,
    input  coh_snp_t    coh_up_snp_i,
    output logic        up_coh_snp_ready_o,
    output up_snp_rsp_t up_coh_snp_rsp_u5_o,

    // Atomics
    input  logic        amo_up_req_valid_i,
    input  amo_up_req_t amo_up_req_i,
    output logic        up_amo_req_ready_o,
    output up_amo_rsp_t up_amo_rsp_u5_o,

    // Installs
    input  logic          mshr_up_install_valid_i,
    input  mshr_install_t mshr_up_install_i,
    output logic          up_mshr_install_ready_o,
    output mshr_event_t   up_installed_u4_o,
    output mshr_event_t   up_coh_compack_u5_o,
    output fill_update_t  up_mshr_fill_upd_u4_o,
    input  mshr_barred_t  mshr_up_barred_i,
    input  amo_hold_t     amo_up_hold_i,

    // Store buffer
    input  logic        sb_up_drain_valid_i,
    input  sb_drain_t   sb_up_drain_i,
    output logic        up_sb_drain_ready_o,
    output up_sb_fail_t up_sb_fail_u2_o,
    output up_sb_done_t up_sb_done_u4_o,
    input  logic        sb_up_head_valid_i,
    input  sb_drain_t   sb_up_head_i,

    // Coherence controller
    output up_reserve_t  up_coh_reserve_u0_o,
    input  coh_reserve_t coh_up_reserve_u0_i,
    output wb_release_t  up_coh_wb_release_o,
    output up_evict_t    up_coh_evict_u4_o,
    output line_event_t  up_coh_wb_lookup_u2_o,
    output line_event_t  up_coh_victim_u2_o,
    input  wb_match_t    coh_up_wb_match_u2_i,
    output line_event_t  up_inv_u4_o,

    // Cache arrays
    output up_tag_rd_t  up_dc_tag_rd_u0_o,
    input  dc_up_tag_t  dc_up_tag_u1_i,
    output up_dc_rd_t   up_dc_data_rd_u1_o,
    input  line_data_t  dc_up_data_u2_i,
    output up_dc_wr_t   up_dc_wr_u4_o,
    output plru_touch_t up_dc_touch_u4_o
);

  // verilog_format: off
  localparam int unsigned SRC_N       = 4;
  localparam int unsigned SRC_SNOOP   = 0;
  localparam int unsigned SRC_ATOM    = 1;
  localparam int unsigned SRC_INSTALL = 2;
  localparam int unsigned SRC_DRAIN   = 3;
  localparam int unsigned BUSY_N      = 4;
  localparam int unsigned STARVE_W    = $clog2(DRAIN_STARVE + 1);
  // verilog_format: on

  typedef enum logic [1:0] {
    KIND_SNOOP   = 2'd0,
    KIND_ATOM    = 2'd1,
    KIND_INSTALL = 2'd2,
    KIND_DRAIN   = 2'd3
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
    amo_up_req_t req;
    sb_idx_t     sb_idx;
    line_mask_t  store_mask;
    line_data_t  data;
  } up_op_t;

  // U1 decision carried to U3
  typedef struct packed {
    logic       hit;
    way_idx_t   way;
    coh_state_e state;
    logic       evict;
    tag_t       victim_tag;
    coh_state_e victim_state;
    logic       perform;
  } up_look_t;

  typedef struct packed {
    logic       valid;
    wb_idx_t    wb;
    line_addr_t line;
    coh_state_e state;
  } evict_ctl_t;

  typedef struct packed {
    logic       valid;
    line_addr_t line;
    line_mask_t mask;
  } fill_ctl_t;

  typedef struct packed {
    logic      valid;
    snp_idx_t  idx;
    rspo_msg_e msg;
    logic      dirty;
    logic      from_wb;
    wb_idx_t   wb;
  } snp_ctl_t;

  // U0
  logic        [   SRC_N-1:0] src_valid;
  set_idx_t    [   SRC_N-1:0] src_set;
  logic        [   SRC_N-1:0] src_eligible;
  logic        [   SRC_N-1:0] src_pick;
  logic        [   SRC_N-1:0] src_accept;
  logic        [  BUSY_N-1:0] busy_valid;
  set_idx_t    [  BUSY_N-1:0] busy_set;
  logic                       drain_first;
  logic                       reserve_needed;
  logic                       install_writable;
  logic        [STARVE_W-1:0] starve_q;
  up_op_t                     u1_d;

  // U1
  up_op_t                     u1_q;
  logic                       look_hit;
  way_idx_t                   look_hit_way;
  coh_state_e                 look_hit_state;
  logic                       look_free;
  way_idx_t                   look_free_way;
  way_idx_t                   look_victim_way;
  // Read by the bound checker
  /* verilator lint_off UNUSEDSIGNAL */
  logic                       look_victim_ok;
  /* verilator lint_on UNUSEDSIGNAL */
  up_look_t                   u1_look;
  logic                       u1_cancel;

  // U2
  up_op_t                     u2_q;
  up_look_t                   u2_look_q;
  logic                       drain_fail_u2;
  line_data_t                 atom_line;
  xlen_t                      atom_word;

  // U3 reads only part of the operation
  /* verilator lint_off UNUSEDSIGNAL */
  up_op_t                     u3_q;
  /* verilator lint_on UNUSEDSIGNAL */
  up_look_t                   u3_look_q;
  line_data_t                 u3_rdata_q;
  xlen_t                      u3_word_q;
  logic                       u3_wb_hit_q;
  wb_idx_t                    u3_wb_q;
  logic                       atom_word_size;
  logic                       atom_perform;
  logic                       atom_store;
  logic        [        31:0] atom_half;
  xlen_t                      atom_mem;
  xlen_t                      atom_result;
  xlen_t                      atom_new;
  xlen_t                      atom_old;
  line_mask_t                 atom_mask;
  line_mask_t                 base_mask;
  line_data_t                 write_data;
  line_mask_t                 write_mask;
  logic                       snoop_owner;
  logic                       snoop_kill;
  up_dc_wr_t                  u4_wr_d;
  evict_ctl_t                 u4_evict_d;
  line_event_t                u4_inv_d;
  mshr_event_t                u4_installed_d;
  up_sb_done_t                u4_sb_done_d;
  fill_ctl_t                  u4_fill_d;
  plru_touch_t                u4_touch_d;
  snp_ctl_t                   u4_snp_d;
  mshr_event_t                u4_compack_d;
  up_amo_rsp_t                u4_amo_d;

  // U4
  logic                       u4_busy_q;
  set_idx_t                   u4_set_q;
  up_dc_wr_t                  u4_wr_q;
  evict_ctl_t                 u4_evict_q;
  line_event_t                u4_inv_q;
  mshr_event_t                u4_installed_q;
  up_sb_done_t                u4_sb_done_q;
  fill_ctl_t                  u4_fill_q;
  plru_touch_t                u4_touch_q;
  snp_ctl_t                   u4_snp_q;
  mshr_event_t                u4_compack_q;
  up_amo_rsp_t                u4_amo_q;
  line_data_t                 u4_rdata_q;

  // U5
  up_snp_rsp_t                u5_snp_q;
  mshr_event_t                u5_compack_q;
  up_amo_rsp_t                u5_amo_q;

  // --------------------------------------------------------------------------
  // U0 arbitration
  // --------------------------------------------------------------------------

  // A drain that fails in U2 holds off new drains, since the SB is rewinding
  assign drain_fail_u2 = u2_q.valid && (u2_q.kind == KIND_DRAIN) && !u2_look_q.perform;

  always_comb begin
    src_valid[SRC_SNOOP] = coh_up_snp_valid_i;
    src_valid[SRC_ATOM] = amo_up_req_valid_i;
    src_valid[SRC_INSTALL] = mshr_up_install_valid_i;
    src_valid[SRC_DRAIN] = sb_up_drain_valid_i && !drain_fail_u2;

    src_set[SRC_SNOOP] = coh_up_snp_i.line[SET_W-1:0];
    src_set[SRC_ATOM] = amo_up_req_i.pa[LINE_OFF_W+:SET_W];
    src_set[SRC_INSTALL] = mshr_up_install_i.line[SET_W-1:0];
    src_set[SRC_DRAIN] = sb_up_drain_i.line[SET_W-1:0];

    busy_valid = {u4_busy_q, u3_q.valid, u2_q.valid, u1_q.valid};
    busy_set = {u4_set_q, u3_q.line[SET_W-1:0], u2_q.line[SET_W-1:0], u1_q.line[SET_W-1:0]};
  end

  // Same-set interlock
  always_comb begin
    for (int src = 0; src < SRC_N; src++) begin
      src_eligible[src] = src_valid[src];
      for (int stage = 0; stage < BUSY_N; stage++) begin
        if (busy_valid[stage] && (busy_set[stage] == src_set[src])) begin
          src_eligible[src] = 1'b0;
        end
      end
    end
  end

  // Priority
  assign drain_first = starve_q >= STARVE_W'(DRAIN_STARVE);

  always_comb begin
    src_pick = '0;
    if (src_eligible[SRC_SNOOP]) begin
      src_pick[SRC_SNOOP] = 1'b1;
    end else if (src_eligible[SRC_ATOM]) begin
      src_pick[SRC_ATOM] = 1'b1;
    end else if (src_eligible[SRC_DRAIN] && drain_first) begin
      src_pick[SRC_DRAIN] = 1'b1;
    end else if (src_eligible[SRC_INSTALL]) begin
      src_pick[SRC_INSTALL] = 1'b1;
    end else if (src_eligible[SRC_DRAIN]) begin
      src_pick[SRC_DRAIN] = 1'b1;
    end
  end

  // Resources
  always_comb begin
    up_coh_reserve_u0_o = '0;
    up_coh_reserve_u0_o.wb = src_pick[SRC_INSTALL] && !mshr_up_install_i.upgrade;
    up_coh_reserve_u0_o.put = src_pick[SRC_INSTALL] && !mshr_up_install_i.upgrade;
    up_coh_reserve_u0_o.compack = src_pick[SRC_INSTALL];
    reserve_needed = |up_coh_reserve_u0_o;
    src_accept = src_pick & {SRC_N{!reserve_needed || coh_up_reserve_u0_i.granted}};
  end

  assign up_coh_snp_ready_o      = src_accept[SRC_SNOOP];
  assign up_amo_req_ready_o      = src_accept[SRC_ATOM];
  assign up_mshr_install_ready_o = src_accept[SRC_INSTALL];
  assign up_sb_drain_ready_o     = src_accept[SRC_DRAIN];

  // Tag read for the picked source
  always_comb begin
    up_dc_tag_rd_u0_o.valid = |src_pick;
    up_dc_tag_rd_u0_o.set   = '0;
    for (int src = 0; src < SRC_N; src++) begin
      if (src_pick[src]) begin
        up_dc_tag_rd_u0_o.set = src_set[src];
      end
    end
  end

  // Drain starvation
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      starve_q <= '0;
    end else if (src_accept[SRC_DRAIN]) begin
      starve_q <= '0;
    end else if (sb_up_drain_valid_i && !drain_first) begin
      starve_q <= starve_q + 1'b1;
    end
  end

  // --------------------------------------------------------------------------
  // U0 operation capture
  // --------------------------------------------------------------------------

  assign install_writable = mshr_up_install_i.upgrade ||
      (mshr_up_install_i.grant == COH_M) || (mshr_up_install_i.grant == COH_E);

  always_comb begin
    u1_d       = '0;
    u1_d.valid = |src_accept;
    u1_d.req   = amo_up_req_i;

    case (1'b1)
      src_accept[SRC_SNOOP]: begin
        u1_d.kind    = KIND_SNOOP;
        u1_d.line    = coh_up_snp_i.line;
        u1_d.snp_idx = coh_up_snp_i.idx;
        u1_d.snp_msg = coh_up_snp_i.msg;
      end
      src_accept[SRC_ATOM]: begin
        u1_d.kind        = KIND_ATOM;
        u1_d.line        = amo_up_req_i.pa[PA_W-1:LINE_OFF_W];
        u1_d.atom        = 1'b1;
        u1_d.atom_answer = 1'b1;
      end
      src_accept[SRC_INSTALL]: begin
        u1_d.kind        = KIND_INSTALL;
        u1_d.line        = mshr_up_install_i.line;
        u1_d.mshr        = mshr_up_install_i.mshr;
        u1_d.grant       = mshr_up_install_i.grant;
        u1_d.upgrade     = mshr_up_install_i.upgrade;
        u1_d.poison      = mshr_up_install_i.poison;
        u1_d.wb_held     = up_coh_reserve_u0_o.wb;
        u1_d.wb          = coh_up_reserve_u0_i.wb;
        u1_d.head_store  = mshr_up_install_i.sb_head && install_writable;
        u1_d.atom        = mshr_up_install_i.amo && install_writable;
        u1_d.atom_answer = mshr_up_install_i.amo;
        u1_d.sb_idx      = sb_up_head_i.idx;
        u1_d.store_mask  = u1_d.head_store ? sb_up_head_i.mask : '0;
        for (int byte_idx = 0; byte_idx < LINE_BYTES; byte_idx++) begin
          u1_d.data[byte_idx*8+:8] = u1_d.store_mask[byte_idx] ?
              sb_up_head_i.data[byte_idx*8+:8] : mshr_up_install_i.data[byte_idx*8+:8];
        end
      end
      src_accept[SRC_DRAIN]: begin
        u1_d.kind       = KIND_DRAIN;
        u1_d.line       = sb_up_drain_i.line;
        u1_d.sb_idx     = sb_up_drain_i.idx;
        u1_d.store_mask = sb_up_drain_i.mask;
        u1_d.data       = sb_up_drain_i.data;
      end
      default: ;
    endcase
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      u1_q <= '0;
    end else begin
      u1_q.valid <= u1_d.valid;
      if (u1_d.valid) begin
        u1_q <= u1_d;
      end
    end
  end

  // --------------------------------------------------------------------------
  // U1 lookup
  // --------------------------------------------------------------------------

  lgh_update_pipe_lookup u_lookup (
      .dc_up_tag_u1_i    (dc_up_tag_u1_i),
      .line_i            (u1_q.line),
      .mshr_up_barred_i  (mshr_up_barred_i),
      .sb_up_head_valid_i(sb_up_head_valid_i),
      .sb_up_head_line_i (sb_up_head_i.line),
      .amo_up_hold_i     (amo_up_hold_i),
      .hit_o             (look_hit),
      .hit_way_o         (look_hit_way),
      .hit_state_o       (look_hit_state),
      .free_o            (look_free),
      .free_way_o        (look_free_way),
      .victim_way_o      (look_victim_way),
      .victim_ok_o       (look_victim_ok)
  );

  always_comb begin
    u1_look              = '0;
    u1_look.hit          = look_hit;
    u1_look.way          = look_hit_way;
    u1_look.state        = look_hit_state;
    u1_look.victim_tag   = dc_up_tag_u1_i.tag[look_victim_way];
    u1_look.victim_state = coh_state_e'(dc_up_tag_u1_i.state[look_victim_way]);

    case (u1_q.kind)
      KIND_INSTALL: begin
        if (u1_q.upgrade) begin
          u1_look.perform = look_hit;
        end else begin
          u1_look.perform = 1'b1;
          if (!look_hit && look_free) begin
            u1_look.way = look_free_way;
          end else if (!look_hit) begin
            u1_look.way   = look_victim_way;
            u1_look.evict = 1'b1;
          end
        end
      end
      KIND_DRAIN, KIND_ATOM: begin
        u1_look.perform = look_hit && ((look_hit_state == COH_M) || (look_hit_state == COH_E));
      end
      default: ;
    endcase
  end

  // Line read of one way across every bank. The banks are claimed from the
  // operation alone, so the load grant does not wait for the tag compare.
  // A data install reads only for its victim, so it reads the victim way even
  // when it writes a hit or free way, which keeps that choice off the read.
  always_comb begin
    up_dc_data_rd_u1_o.valid = 1'b0;
    up_dc_data_rd_u1_o.set   = u1_q.line[SET_W-1:0];
    up_dc_data_rd_u1_o.way   = look_hit_way;
    if (u1_q.kind == KIND_INSTALL && !u1_q.upgrade) begin
      up_dc_data_rd_u1_o.way = look_victim_way;
    end
    up_dc_data_rd_u1_o.banks = '1;
    case (u1_q.kind)
      KIND_SNOOP:   up_dc_data_rd_u1_o.valid = u1_q.valid && (u1_q.snp_msg != SNP_INV);
      KIND_ATOM:    up_dc_data_rd_u1_o.valid = u1_q.valid;
      KIND_INSTALL: up_dc_data_rd_u1_o.valid = u1_q.valid && (!u1_q.upgrade || u1_q.atom);
      default:      up_dc_data_rd_u1_o.valid = 1'b0;
    endcase
  end

  // Drains younger than a drain failing in U2 are dropped on their way out of U1
  assign u1_cancel = drain_fail_u2 && (u1_q.kind == KIND_DRAIN);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      u2_q      <= '0;
      u2_look_q <= '0;
    end else begin
      u2_q.valid <= u1_q.valid && !u1_cancel;
      if (u1_q.valid) begin
        u2_q       <= u1_q;
        u2_q.valid <= !u1_cancel;
        u2_look_q  <= u1_look;
      end
    end
  end

  // --------------------------------------------------------------------------
  // U2 store-buffer check, writeback lookup and data read
  // --------------------------------------------------------------------------

  always_comb begin
    up_sb_fail_u2_o.valid = drain_fail_u2;
    up_sb_fail_u2_o.idx = u2_q.sb_idx;
    up_sb_fail_u2_o.shared = u2_look_q.hit && (u2_look_q.state == COH_S);

    up_coh_wb_lookup_u2_o.valid = u2_q.valid && (u2_q.kind == KIND_SNOOP);
    up_coh_wb_lookup_u2_o.line = u2_q.line;

    up_coh_victim_u2_o.valid = u2_q.valid && (u2_q.kind == KIND_INSTALL) && u2_look_q.evict;
    up_coh_victim_u2_o.line = {u2_look_q.victim_tag, u2_q.line[SET_W-1:0]};

    up_coh_wb_release_o.valid = u2_q.valid && (u2_q.kind == KIND_INSTALL) && u2_q.wb_held &&
        !u2_look_q.evict;
    up_coh_wb_release_o.wb = u2_q.wb;
  end

  // Atomic word from the fill data or the array
  assign atom_line = (u2_q.kind == KIND_INSTALL && !u2_q.upgrade) ? u2_q.data : dc_up_data_u2_i;
  assign atom_word = atom_line[u2_q.req.pa[LINE_OFF_W-1:WORD_OFF_W]*XLEN+:XLEN];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      u3_q        <= '0;
      u3_look_q   <= '0;
      u3_rdata_q  <= '0;
      u3_word_q   <= '0;
      u3_wb_hit_q <= 1'b0;
      u3_wb_q     <= '0;
    end else begin
      u3_q.valid <= u2_q.valid;
      if (u2_q.valid) begin
        u3_q        <= u2_q;
        u3_look_q   <= u2_look_q;
        u3_rdata_q  <= dc_up_data_u2_i;
        u3_word_q   <= atom_word;
        u3_wb_hit_q <= coh_up_wb_match_u2_i.hit;
        u3_wb_q     <= coh_up_wb_match_u2_i.wb;
      end
    end
  end

  // --------------------------------------------------------------------------
  // U3 atomic
  // --------------------------------------------------------------------------

  assign atom_word_size = (u3_q.req.size == SIZE_W);
  assign atom_half      = u3_q.req.pa[WORD_OFF_W-1] ? u3_word_q[63:32] : u3_word_q[31:0];
  assign atom_mem       = atom_word_size ? {{32{atom_half[31]}}, atom_half} : u3_word_q;
  assign atom_perform   = u3_q.atom && u3_look_q.perform;
  assign atom_store     = atom_perform && (u3_q.req.kind != ATOM_LR);

  lgh_amo_alu u_alu (
      .amo_i   (u3_q.req.amo),
      .word_i  (atom_word_size),
      .mem_i   (atom_mem),
      .src_i   (u3_q.req.data),
      .result_o(atom_result)
  );

  always_comb begin
    if (u3_q.req.kind == ATOM_SC) begin
      atom_new = u3_q.req.data;
      atom_old = '0;
    end else begin
      atom_new = atom_result;
      atom_old = atom_mem;
    end
    if (atom_word_size) begin
      atom_new = {2{atom_new[31:0]}};
    end

    atom_mask = '0;
    if (atom_store) begin
      atom_mask[u3_q.req.pa[LINE_OFF_W-1:WORD_OFF_W]*WORD_BYTES+:WORD_BYTES] =
          size_mask(u3_q.req.size, u3_q.req.pa[WORD_OFF_W-1:0]);
    end
  end

  // --------------------------------------------------------------------------
  // U3 merge
  // --------------------------------------------------------------------------

  always_comb begin
    base_mask = '0;
    if (u3_look_q.perform) begin
      case (u3_q.kind)
        KIND_INSTALL: base_mask = u3_q.upgrade ? u3_q.store_mask : '1;
        KIND_DRAIN:   base_mask = u3_q.store_mask;
        default:      base_mask = '0;
      endcase
    end

    for (int byte_idx = 0; byte_idx < LINE_BYTES; byte_idx++) begin
      write_data[byte_idx*8+:8] = atom_mask[byte_idx] ?
          atom_new[(byte_idx%WORD_BYTES)*8+:8] : u3_q.data[byte_idx*8+:8];
    end
    write_mask = base_mask | atom_mask;
  end

  // --------------------------------------------------------------------------
  // U3 snoop answer
  // --------------------------------------------------------------------------

  assign snoop_owner = u3_look_q.hit && ((u3_look_q.state == COH_M) || (u3_look_q.state == COH_E));
  assign snoop_kill  = u3_look_q.hit && (u3_q.snp_msg != SNP_FWDGETS);

  always_comb begin
    u4_snp_d       = '0;
    u4_snp_d.valid = u3_q.valid && (u3_q.kind == KIND_SNOOP);
    u4_snp_d.idx   = u3_q.snp_idx;
    if (u3_q.snp_msg == SNP_INV) begin
      u4_snp_d.msg = RSPO_INV_ACK;
    end else if (snoop_owner) begin
      u4_snp_d.msg   = RSPO_SNOOP_DATA;
      u4_snp_d.dirty = (u3_look_q.state == COH_M);
    end else if (!u3_look_q.hit && u3_wb_hit_q) begin
      // The coherence controller settles message, dirty flag and data from
      // the entry, because only it knows the writeback state.
      u4_snp_d.msg = RSPO_SNOOP_DATA;
    end else begin
      u4_snp_d.msg = RSPO_SNOOP_ACK;
    end
    u4_snp_d.from_wb = !u3_look_q.hit && u3_wb_hit_q;
    u4_snp_d.wb      = u3_wb_q;
  end

  // --------------------------------------------------------------------------
  // U3 array write and events
  // --------------------------------------------------------------------------

  always_comb begin
    u4_wr_d      = '0;
    u4_wr_d.set  = u3_q.line[SET_W-1:0];
    u4_wr_d.way  = u3_look_q.way;
    u4_wr_d.tag  = u3_q.line[LINE_W-1:SET_W];
    u4_wr_d.data = write_data;

    if (u3_q.valid) begin
      case (u3_q.kind)
        KIND_INSTALL: begin
          u4_wr_d.valid    = u3_look_q.perform;
          u4_wr_d.tag_we   = !u3_q.upgrade;
          u4_wr_d.state_we = 1'b1;
          u4_wr_d.state    = (u3_q.upgrade || u3_q.head_store || atom_store) ? COH_M : u3_q.grant;
          u4_wr_d.data_we  = write_mask;
        end
        KIND_DRAIN, KIND_ATOM: begin
          u4_wr_d.valid    = u3_look_q.perform && ((|write_mask) || (u3_look_q.state == COH_E));
          u4_wr_d.state_we = (u3_look_q.state == COH_E);
          u4_wr_d.state    = COH_M;
          u4_wr_d.data_we  = write_mask;
        end
        default: begin
          u4_wr_d.valid    = u3_look_q.hit && (snoop_kill || snoop_owner);
          u4_wr_d.state_we = 1'b1;
          u4_wr_d.state    = snoop_kill ? COH_I : COH_S;
        end
      endcase
    end
  end

  always_comb begin
    u4_evict_d.valid = u3_q.valid && (u3_q.kind == KIND_INSTALL) && u3_look_q.evict;
    u4_evict_d.wb = u3_q.wb;
    u4_evict_d.line = {u3_look_q.victim_tag, u3_q.line[SET_W-1:0]};
    u4_evict_d.state = u3_look_q.victim_state;

    u4_inv_d.valid = u4_evict_d.valid || (u3_q.valid && (u3_q.kind == KIND_SNOOP) && snoop_kill);
    u4_inv_d.line = u4_evict_d.valid ? u4_evict_d.line : u3_q.line;

    u4_installed_d.valid = u3_q.valid && (u3_q.kind == KIND_INSTALL);
    u4_installed_d.mshr = u3_q.mshr;
    u4_installed_d.line = u3_q.line;
    u4_compack_d = u4_installed_d;

    u4_sb_done_d.valid = u3_q.valid && u3_look_q.perform &&
        ((u3_q.kind == KIND_DRAIN) || ((u3_q.kind == KIND_INSTALL) && u3_q.head_store));
    u4_sb_done_d.idx = u3_q.sb_idx;

    u4_fill_d.mask = (u3_look_q.perform ? u3_q.store_mask : '0) | atom_mask;
    u4_fill_d.valid = u3_q.valid && (|u4_fill_d.mask);
    u4_fill_d.line = u3_q.line;

    u4_touch_d.valid = u3_q.valid && u3_look_q.perform && (u3_q.kind != KIND_SNOOP);
    u4_touch_d.set = u3_q.line[SET_W-1:0];
    u4_touch_d.way = u3_look_q.way;

    u4_amo_d.valid = u3_q.valid && u3_q.atom_answer;
    u4_amo_d.performed = atom_perform;
    u4_amo_d.shared = u3_look_q.hit && (u3_look_q.state == COH_S) && (u3_q.kind == KIND_ATOM);
    u4_amo_d.data = atom_old;
    u4_amo_d.poison = u3_q.poison;
  end

  // --------------------------------------------------------------------------
  // U4 registers
  // --------------------------------------------------------------------------

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      u4_busy_q      <= 1'b0;
      u4_set_q       <= '0;
      u4_wr_q        <= '0;
      u4_evict_q     <= '0;
      u4_inv_q       <= '0;
      u4_installed_q <= '0;
      u4_sb_done_q   <= '0;
      u4_fill_q      <= '0;
      u4_touch_q     <= '0;
      u4_snp_q       <= '0;
      u4_compack_q   <= '0;
      u4_amo_q       <= '0;
      u4_rdata_q     <= '0;
    end else begin
      u4_busy_q      <= u3_q.valid;
      u4_set_q       <= u3_q.line[SET_W-1:0];
      u4_wr_q        <= u4_wr_d;
      u4_evict_q     <= u4_evict_d;
      u4_inv_q       <= u4_inv_d;
      u4_installed_q <= u4_installed_d;
      u4_sb_done_q   <= u4_sb_done_d;
      u4_fill_q      <= u4_fill_d;
      u4_touch_q     <= u4_touch_d;
      u4_snp_q       <= u4_snp_d;
      u4_compack_q   <= u4_compack_d;
      u4_amo_q       <= u4_amo_d;
      if (u3_q.valid) begin
        u4_rdata_q <= u3_rdata_q;
      end
    end
  end

  assign up_dc_wr_u4_o     = u4_wr_q;
  assign up_dc_touch_u4_o  = u4_touch_q;
  assign up_inv_u4_o       = u4_inv_q;
  assign up_installed_u4_o = u4_installed_q;
  assign up_sb_done_u4_o   = u4_sb_done_q;

  always_comb begin
    up_coh_evict_u4_o.valid     = u4_evict_q.valid;
    up_coh_evict_u4_o.wb        = u4_evict_q.wb;
    up_coh_evict_u4_o.line      = u4_evict_q.line;
    up_coh_evict_u4_o.state     = u4_evict_q.state;
    up_coh_evict_u4_o.poison    = 1'b0;
    up_coh_evict_u4_o.data      = u4_rdata_q;

    up_mshr_fill_upd_u4_o.valid = u4_fill_q.valid;
    up_mshr_fill_upd_u4_o.line  = u4_fill_q.line;
    up_mshr_fill_upd_u4_o.mask  = u4_fill_q.mask;
    up_mshr_fill_upd_u4_o.data  = u4_wr_q.data;
  end

  // --------------------------------------------------------------------------
  // U5 responses
  // --------------------------------------------------------------------------

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      u5_snp_q     <= '0;
      u5_compack_q <= '0;
      u5_amo_q     <= '0;
    end else begin
      u5_snp_q.valid <= u4_snp_q.valid;
      if (u4_snp_q.valid) begin
        u5_snp_q.idx     <= u4_snp_q.idx;
        u5_snp_q.msg     <= u4_snp_q.msg;
        u5_snp_q.dirty   <= u4_snp_q.dirty;
        u5_snp_q.poison  <= 1'b0;
        u5_snp_q.from_wb <= u4_snp_q.from_wb;
        u5_snp_q.wb      <= u4_snp_q.wb;
        u5_snp_q.data    <= u4_rdata_q;
      end
      u5_compack_q <= u4_compack_q;
      u5_amo_q     <= u4_amo_q;
    end
  end

  assign up_coh_snp_rsp_u5_o = u5_snp_q;
  assign up_coh_compack_u5_o = u5_compack_q;
  assign up_amo_rsp_u5_o     = u5_amo_q;

endmodule
