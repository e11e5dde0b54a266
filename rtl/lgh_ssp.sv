// ----------------------------------------------------------------------------
// lgh_ssp.sv
// Store-set memory-dependence predictor
// ----------------------------------------------------------------------------

module lgh_ssp
  import lgh_pkg::*;
#(
    parameter int unsigned SP_N = 2
) (
    input logic clk_i,
    input logic rst_ni,

    // Dispatch
    input logic    [DISP_N-1:0] core_ssp_disp_valid_i,
    input disp_t   [DISP_N-1:0] core_ssp_disp_i,
    input logic                 lsu_ssp_disp_ready_i,
    input lq_pos_t [DISP_N-1:0] lq_ssp_disp_pos_i,
    input sq_pos_t [DISP_N-1:0] sq_ssp_disp_pos_i,

    // Flush
    input logic    core_ssp_flush_valid_i,
    input sq_pos_t core_ssp_flush_sq_i,

    // Store addresses and violations. Only the position and the park flag
    // of an address are read.
    /* verilator lint_off UNUSEDSIGNAL */
    input sp_sq_wr_t [SP_N-1:0] sp_ssp_addr_sm_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input sp_viol_t  [SP_N-1:0] sp_ssp_viol_sm_i,
    input lq_vec_t   [SP_N-1:0] lq_ssp_viol_i,
    input lp_lq_wb_t [LP_N-1:0] lp_ssp_wb_lw_i,

    // Load pipes
    input  lq_pos_t   [LP_N-1:0] lp_ssp_idx_la_i,
    output ssp_wait_t [LP_N-1:0] ssp_lp_wait_la_o,

    // Store pipes and store queue. Only the index of a store in ST is read.
    /* verilator lint_off UNUSEDSIGNAL */
    input  sq_pos_t [SP_N-1:0] sp_ssp_sq_st_i,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic    [SP_N-1:0] ssp_sp_hold_sm_o,
    output logic    [SQ_N-1:0] ssp_sq_wait_o,

    // Registers
    input  logic      regs_ssp_enable_i,
    input  ssp_cfg_t  regs_ssp_cfg_i,
    output ssp_stat_t ssp_regs_stat_o
);

  typedef logic [SSIT_ROW_W-1:0] row_t;
  typedef logic [SQ_IDX_W-1:0] sq_idx_t;

  typedef struct packed {
    logic        load_write;
    ssit_idx_t   load_idx;
    logic        store_write;
    ssit_idx_t   store_idx;
    ssit_entry_t entry;
  } train_t;

  function automatic logic sq_at_or_after(sq_pos_t sq, sq_pos_t limit);
    return (sq.wrap == limit.wrap) ? (sq.idx >= limit.idx) : (sq.idx < limit.idx);
  endfunction

  // --------------------------------------------------------------------------
  // Address writes
  // --------------------------------------------------------------------------

  // Store addresses written into the SQ in this cycle, by either pipe
  logic [SP_N-1:0] addr_event;

  for (genvar pipe = 0; pipe < SP_N; pipe++) begin : g_addr
    assign addr_event[pipe] = sp_ssp_addr_sm_i[pipe].valid && !sp_ssp_addr_sm_i[pipe].park;
  end

  function automatic logic addr_written(sq_pos_t sq);
    logic written;
    written = 1'b0;
    for (int pipe = 0; pipe < SP_N; pipe++) begin
      written |= addr_event[pipe] && sq == sp_ssp_addr_sm_i[pipe].sq;
    end
    return written;
  endfunction

  // Waits compare the SQ index alone
  function automatic logic addr_idx_written(sq_idx_t idx);
    logic written;
    written = 1'b0;
    for (int pipe = 0; pipe < SP_N; pipe++) begin
      written |= addr_event[pipe] && idx == sp_ssp_addr_sm_i[pipe].sq.idx;
    end
    return written;
  endfunction

  // --------------------------------------------------------------------------
  // Flush
  // --------------------------------------------------------------------------

  // The LFST is cleared a cycle after the flush. Nothing reads it in that
  // cycle, because D1 then holds the dispatch of the flush cycle, which is
  // never accepted.
  logic    flush_q;
  sq_pos_t flush_sq_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      flush_q    <= 1'b0;
      flush_sq_q <= '0;
    end else begin
      flush_q    <= core_ssp_flush_valid_i;
      flush_sq_q <= core_ssp_flush_sq_i;
    end
  end

  // --------------------------------------------------------------------------
  // Sweep and clear interval
  // --------------------------------------------------------------------------

  logic   sweep_q;
  logic   d1_sweep_q;
  row_t   sweep_row_q;
  count_t interval_q;
  count_t interval_count_q;
  logic   interval_changed;
  logic   interval_due;

  assign interval_changed = regs_ssp_cfg_i.interval != interval_q;
  assign interval_due = !sweep_q && !interval_changed && regs_ssp_cfg_i.interval != '0 &&
      interval_count_q + count_t'(1) >= regs_ssp_cfg_i.interval;

  // The sweep is running out of reset and clears row 0 in the first cycle
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      sweep_q          <= 1'b1;
      sweep_row_q      <= '0;
      interval_q       <= SSP_INTERVAL_RESET;
      interval_count_q <= '0;
    end else begin
      interval_q <= regs_ssp_cfg_i.interval;
      if (sweep_q) begin
        sweep_row_q      <= sweep_row_q + row_t'(1);
        sweep_q          <= sweep_row_q != row_t'(SSIT_ROWS - 1);
        interval_count_q <= '0;
      end else if (interval_due) begin
        sweep_q          <= 1'b1;
        sweep_row_q      <= '0;
        interval_count_q <= '0;
      end else if (interval_changed) begin
        interval_count_q <= '0;
      end else begin
        interval_count_q <= interval_count_q + count_t'(1);
      end
    end
  end

  // --------------------------------------------------------------------------
  // Training
  // --------------------------------------------------------------------------

  ssp_viol_t              viol;
  logic        [SP_N-1:0] viol_found;
  ssit_idx_t   [LQ_N-1:0] lq_index_q;
  ssit_entry_t [LQ_N-1:0] lq_entry_q;
  ssit_idx_t   [SQ_N-1:0] sq_index_q;
  ssit_entry_t [SQ_N-1:0] sq_entry_q;
  logic        [SQ_N-1:0] sq_store_q;

  lgh_ssp_viol #(
      .SP_N(SP_N)
  ) u_viol (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .sp_ssp_viol_sm_i(sp_ssp_viol_sm_i),
      .lq_ssp_viol_i   (lq_ssp_viol_i),
      .lp_ssp_wb_lw_i  (lp_ssp_wb_lw_i),
      .ssp_viol_o      (viol),
      .ssp_viol_found_o(viol_found)
  );

  ssit_idx_t   viol_load_idx;
  ssit_entry_t viol_load_entry;
  ssit_idx_t   viol_store_idx;
  ssit_entry_t viol_store_entry;
  train_t      train_request;
  ssid_t       smaller_ssid;

  assign viol_load_idx = lq_index_q[viol.lq.idx];
  assign viol_load_entry = lq_entry_q[viol.lq.idx];
  assign viol_store_idx = sq_index_q[viol.sq.idx];
  assign viol_store_entry = sq_entry_q[viol.sq.idx];
  assign smaller_ssid = (viol_load_entry.ssid < viol_store_entry.ssid) ? viol_load_entry.ssid
                                                                        : viol_store_entry.ssid;

  // Update rule of the original store-set scheme, on the entries read at
  // dispatch. Only a violation by a plain store trains.
  always_comb begin
    train_request           = '0;
    train_request.load_idx  = viol_load_idx;
    train_request.store_idx = viol_store_idx;
    if (viol.valid && sq_store_q[viol.sq.idx]) begin
      case ({
        viol_load_entry.valid, viol_store_entry.valid
      })
        2'b00: begin
          train_request.load_write = 1'b1;
          train_request.store_write = 1'b1;
          train_request.entry = '{
              valid: 1'b1,
              ssid: viol_store_idx[SSID_W-1:0] ^ ssid_t'(viol_store_idx[SSIT_IDX_W-1:SSID_W])
          };
        end
        2'b10: begin
          train_request.store_write = 1'b1;
          train_request.entry       = viol_load_entry;
        end
        2'b01: begin
          train_request.load_write = 1'b1;
          train_request.entry      = viol_store_entry;
        end
        default: begin
          train_request.load_write  = viol_load_entry.ssid != smaller_ssid;
          train_request.store_write = viol_store_entry.ssid != smaller_ssid;
          train_request.entry       = '{valid: 1'b1, ssid: smaller_ssid};
        end
      endcase
    end
  end

  // The violation arrives a cycle after the store's SM cycle, so a request is
  // written in its own cycle. A violation that meets a write left over from
  // the previous request, or a sweep in this or the previous cycle, is not
  // trained.
  train_t                    train_q;
  train_t                    train_now;
  train_t                    train_left;
  ssit_wr_t                  ssit_wr;
  logic                      train_same_row;

  logic     [SSIT_LANES-1:0] train_load_lane;
  logic     [SSIT_LANES-1:0] train_store_lane;

  always_comb begin
    train_now = train_q;
    if (!train_q.load_write && !train_q.store_write && !d1_sweep_q) begin
      train_now = train_request;
    end
  end

  // The load entry is written first, together with the store entry when
  // both are in one row
  assign train_load_lane = SSIT_LANES'(1) << train_now.load_idx[SSIT_IDX_W-1:SSIT_ROW_W];
  assign train_store_lane = SSIT_LANES'(1) << train_now.store_idx[SSIT_IDX_W-1:SSIT_ROW_W];
  assign train_same_row = train_now.load_idx[SSIT_ROW_W-1:0] == train_now.store_idx[SSIT_ROW_W-1:0];

  always_comb begin
    ssit_wr    = '0;
    train_left = train_now;
    if (sweep_q) begin
      ssit_wr.valid = 1'b1;
      ssit_wr.row   = sweep_row_q;
      ssit_wr.lanes = '1;
    end else if (train_now.load_write) begin
      ssit_wr.valid = 1'b1;
      ssit_wr.row   = train_now.load_idx[SSIT_ROW_W-1:0];
      ssit_wr.lanes = train_load_lane;
      ssit_wr.entry = train_now.entry;
      if (train_now.store_write && train_same_row) begin
        ssit_wr.lanes          = ssit_wr.lanes | train_store_lane;
        train_left.store_write = 1'b0;
      end
      train_left.load_write = 1'b0;
    end else if (train_now.store_write) begin
      ssit_wr.valid          = 1'b1;
      ssit_wr.row            = train_now.store_idx[SSIT_ROW_W-1:0];
      ssit_wr.lanes          = train_store_lane;
      ssit_wr.entry          = train_now.entry;
      train_left.store_write = 1'b0;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      train_q <= '0;
    end else if (sweep_q) begin
      train_q <= '0;
    end else begin
      train_q <= train_left;
    end
  end

  // --------------------------------------------------------------------------
  // Lookup, D0: SSIT read
  // --------------------------------------------------------------------------

  logic        [DISP_N-1:0] disp_accept;
  logic        [DISP_N-1:0] disp_load;
  logic        [DISP_N-1:0] disp_store;
  ssit_idx_t   [DISP_N-1:0] disp_idx;
  ssit_entry_t [DISP_N-1:0] ssit_entry;

  always_comb begin
    for (int slot = 0; slot < DISP_N; slot++) begin
      disp_accept[slot] = core_ssp_disp_valid_i[slot] && lsu_ssp_disp_ready_i &&
          !core_ssp_flush_valid_i;
      disp_load[slot] = disp_accept[slot] && core_ssp_disp_i[slot].op == MOP_LOAD;
      disp_store[slot] = disp_accept[slot] && core_ssp_disp_i[slot].op == MOP_STORE;
      disp_idx[slot] = ssit_index(core_ssp_disp_i[slot].pc);
    end
  end

  for (genvar slot = 0; slot < DISP_N; slot++) begin : g_ssit
    lgh_ssp_ssit u_ssit (
        .clk_i              (clk_i),
        .rst_ni             (rst_ni),
        .ssp_ssit_rd_en_i   (disp_load[slot] || disp_store[slot]),
        .ssp_ssit_rd_idx_i  (disp_idx[slot]),
        .ssit_ssp_rd_entry_o(ssit_entry[slot]),
        .ssp_ssit_wr_i      (ssit_wr)
    );
  end

  logic    [DISP_N-1:0] d1_load_q;
  logic    [DISP_N-1:0] d1_store_q;
  lq_pos_t [DISP_N-1:0] d1_lq_q;
  sq_pos_t [DISP_N-1:0] d1_sq_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      d1_load_q  <= '0;
      d1_store_q <= '0;
      d1_lq_q    <= '0;
      d1_sq_q    <= '0;
      d1_sweep_q <= 1'b1;
    end else begin
      d1_load_q  <= disp_load;
      d1_store_q <= disp_store;
      d1_lq_q    <= lq_ssp_disp_pos_i;
      d1_sq_q    <= sq_ssp_disp_pos_i;
      d1_sweep_q <= sweep_q;
    end
  end

  // Queue records for training
  always_ff @(posedge clk_i) begin
    for (int slot = 0; slot < DISP_N; slot++) begin
      if (disp_load[slot]) begin
        lq_index_q[lq_ssp_disp_pos_i[slot].idx] <= disp_idx[slot];
      end
      if (disp_accept[slot] && core_ssp_disp_i[slot].op != MOP_LOAD) begin
        sq_index_q[sq_ssp_disp_pos_i[slot].idx] <= disp_idx[slot];
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      sq_store_q <= '0;
    end else begin
      for (int slot = 0; slot < DISP_N; slot++) begin
        if (disp_accept[slot] && core_ssp_disp_i[slot].op != MOP_LOAD) begin
          sq_store_q[sq_ssp_disp_pos_i[slot].idx] <= disp_store[slot];
        end
      end
    end
  end

  // --------------------------------------------------------------------------
  // Lookup, D1: LFST read and update
  // --------------------------------------------------------------------------

  logic        [LFST_N-1:0] lfst_valid_q;
  sq_pos_t     [LFST_N-1:0] lfst_sq_q;
  ssit_entry_t [DISP_N-1:0] d1_entry;
  ssp_wait_t   [DISP_N-1:0] d1_wait;
  logic        [DISP_N-1:0] d1_store_live;
  logic                     d1_update;

  assign d1_update = !core_ssp_flush_valid_i && !sweep_q;

  // A load sees the youngest store of its set in an earlier slot, and the
  // LFST otherwise. A store whose address is written now is left out.
  always_comb begin
    for (int slot = 0; slot < DISP_N; slot++) begin
      d1_entry[slot] = ssit_entry[slot];
      d1_entry[slot].valid = ssit_entry[slot].valid && !d1_sweep_q;
      d1_store_live[slot] = d1_store_q[slot] && !addr_written(d1_sq_q[slot]);
    end
    for (int slot = 0; slot < DISP_N; slot++) begin
      d1_wait[slot].valid = lfst_valid_q[d1_entry[slot].ssid] &&
          !addr_written(lfst_sq_q[d1_entry[slot].ssid]);
      d1_wait[slot].sq = lfst_sq_q[d1_entry[slot].ssid];
      for (int older = 0; older < slot; older++) begin
        if (d1_store_live[older] && d1_entry[older].valid &&
            d1_entry[older].ssid == d1_entry[slot].ssid) begin
          d1_wait[slot] = '{valid: 1'b1, sq: d1_sq_q[older]};
        end
      end
      d1_wait[slot].valid = d1_wait[slot].valid && d1_entry[slot].valid;
    end
  end

  always_ff @(posedge clk_i) begin
    for (int slot = 0; slot < DISP_N; slot++) begin
      if (d1_load_q[slot]) lq_entry_q[d1_lq_q[slot].idx] <= d1_entry[slot];
      if (d1_store_q[slot]) sq_entry_q[d1_sq_q[slot].idx] <= d1_entry[slot];
    end
  end

  logic [LFST_N-1:0] lfst_clear;

  always_comb begin
    for (int set = 0; set < LFST_N; set++) begin
      lfst_clear[set] = sweep_q || addr_written(lfst_sq_q[set]) ||
          (flush_q && sq_at_or_after(lfst_sq_q[set], flush_sq_q));
    end
  end

  // Clears come first, and a store of this dispatch then takes its set
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      lfst_valid_q <= '0;
    end else begin
      for (int set = 0; set < LFST_N; set++) begin
        if (lfst_clear[set]) lfst_valid_q[set] <= 1'b0;
      end
      for (int slot = 0; slot < DISP_N; slot++) begin
        if (d1_update && d1_store_live[slot] && d1_entry[slot].valid) begin
          lfst_valid_q[d1_entry[slot].ssid] <= 1'b1;
        end
      end
    end
  end

  always_ff @(posedge clk_i) begin
    for (int slot = 0; slot < DISP_N; slot++) begin
      if (d1_update && d1_store_live[slot] && d1_entry[slot].valid) begin
        lfst_sq_q[d1_entry[slot].ssid] <= d1_sq_q[slot];
      end
    end
  end

  // --------------------------------------------------------------------------
  // Load waits
  // --------------------------------------------------------------------------

  logic    [LQ_N-1:0] wait_valid_q;
  sq_pos_t [LQ_N-1:0] wait_sq_q;
  logic    [LQ_N-1:0] wait_alloc;
  logic    [LQ_N-1:0] wait_set;
  ssp_wait_t [LQ_N-1:0] wait_new;

  always_comb begin
    wait_alloc = '0;
    wait_set   = '0;
    wait_new   = '0;
    for (int slot = 0; slot < DISP_N; slot++) begin
      if (disp_load[slot]) wait_alloc[lq_ssp_disp_pos_i[slot].idx] = 1'b1;
      if (d1_update && d1_load_q[slot]) begin
        wait_set[d1_lq_q[slot].idx] = 1'b1;
        wait_new[d1_lq_q[slot].idx] = d1_wait[slot];
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      wait_valid_q <= '0;
    end else begin
      for (int entry = 0; entry < LQ_N; entry++) begin
        if (wait_alloc[entry]) begin
          wait_valid_q[entry] <= 1'b0;
        end else if (wait_set[entry]) begin
          wait_valid_q[entry] <= wait_new[entry].valid;
        end else if (addr_idx_written(wait_sq_q[entry].idx)) begin
          wait_valid_q[entry] <= 1'b0;
        end
      end
    end
  end

  always_ff @(posedge clk_i) begin
    for (int entry = 0; entry < LQ_N; entry++) begin
      if (wait_set[entry]) wait_sq_q[entry] <= wait_new[entry].sq;
    end
  end

  // An address written in this cycle releases the load at once, because
  // the LQ only keeps the wake events of later cycles for a parking load.
  always_comb begin
    for (int pipe = 0; pipe < LP_N; pipe++) begin
      ssp_lp_wait_la_o[pipe].sq = wait_sq_q[lp_ssp_idx_la_i[pipe].idx];
      ssp_lp_wait_la_o[pipe].valid = regs_ssp_enable_i &&
          wait_valid_q[lp_ssp_idx_la_i[pipe].idx] &&
          !addr_idx_written(wait_sq_q[lp_ssp_idx_la_i[pipe].idx].idx);
    end
  end

  // --------------------------------------------------------------------------
  // Store waits
  // --------------------------------------------------------------------------

  // A store is predicted like a load and waits for the previous store of its
  // set, so the stores of one set write their addresses in program order.
  logic      [SQ_N-1:0] store_wait_valid_q;
  sq_pos_t   [SQ_N-1:0] store_wait_sq_q;
  logic      [SQ_N-1:0] store_wait_alloc;
  logic      [SQ_N-1:0] store_wait_set;
  ssp_wait_t [SQ_N-1:0] store_wait_new;

  always_comb begin
    store_wait_alloc = '0;
    store_wait_set   = '0;
    store_wait_new   = '0;
    for (int slot = 0; slot < DISP_N; slot++) begin
      if (disp_accept[slot] && core_ssp_disp_i[slot].op != MOP_LOAD) begin
        store_wait_alloc[sq_ssp_disp_pos_i[slot].idx] = 1'b1;
      end
      if (d1_update && d1_store_q[slot]) begin
        store_wait_set[d1_sq_q[slot].idx] = 1'b1;
        store_wait_new[d1_sq_q[slot].idx] = d1_wait[slot];
      end
    end
  end

  // A sweep drops every store wait along with the LFST
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      store_wait_valid_q <= '0;
    end else begin
      for (int entry = 0; entry < SQ_N; entry++) begin
        if (store_wait_alloc[entry] || sweep_q) begin
          store_wait_valid_q[entry] <= 1'b0;
        end else if (store_wait_set[entry]) begin
          store_wait_valid_q[entry] <= store_wait_new[entry].valid;
        end else if (addr_idx_written(store_wait_sq_q[entry].idx)) begin
          store_wait_valid_q[entry] <= 1'b0;
        end
      end
    end
  end

  always_ff @(posedge clk_i) begin
    for (int entry = 0; entry < SQ_N; entry++) begin
      if (store_wait_set[entry]) store_wait_sq_q[entry] <= store_wait_new[entry].sq;
    end
  end

  // Hold of each store in ST, registered for SM. An address written in SM
  // by either pipe releases a store in ST. A store held in SM whose
  // predecessor writes its address in the same cycle is parked, and the SQ
  // replays it once the wait bit is clear in the next cycle.
  logic [SP_N-1:0] hold_sm_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      hold_sm_q <= '0;
    end else begin
      for (int pipe = 0; pipe < SP_N; pipe++) begin
        hold_sm_q[pipe] <= !sweep_q && store_wait_valid_q[sp_ssp_sq_st_i[pipe].idx] &&
            !addr_idx_written(store_wait_sq_q[sp_ssp_sq_st_i[pipe].idx].idx);
      end
    end
  end

  assign ssp_sp_hold_sm_o = regs_ssp_enable_i ? hold_sm_q : '0;
  assign ssp_sq_wait_o    = regs_ssp_enable_i ? store_wait_valid_q : '0;

  // --------------------------------------------------------------------------
  // Counters
  // --------------------------------------------------------------------------

  // Waits are counted a cycle after LW, as violations are
  logic [1:0] waits;
  logic [1:0] waits_q;

  always_comb begin
    waits = '0;
    for (int pipe = 0; pipe < LP_N; pipe++) begin
      waits += 2'(lp_ssp_wb_lw_i[pipe].valid && lp_ssp_wb_lw_i[pipe].outcome == LDO_PARK &&
                  lp_ssp_wb_lw_i[pipe].wake == WAKE_STORE_ADDR);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      waits_q <= '0;
    end else begin
      waits_q <= waits;
    end
  end

  // Every violation found is counted, also one that does not train
  logic [1:0] violations;

  always_comb begin
    violations = '0;
    for (int pipe = 0; pipe < SP_N; pipe++) violations += 2'(viol_found[pipe]);
  end

  assign ssp_regs_stat_o = '{waits: waits_q, violations: violations};

endmodule
