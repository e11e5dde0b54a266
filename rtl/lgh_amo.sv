// ----------------------------------------------------------------------------
// lgh_amo.sv
// AMO, LR and SC sequencing and the LR reservation
// ----------------------------------------------------------------------------

module lgh_amo
  import lgh_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    // Store queue
    input  logic         sq_amo_valid_i,
    // The ROB ID stays with the SQ entry
    /* verilator lint_off UNUSEDSIGNAL */
    input  sq_amo_t      sq_amo_i,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic         amo_sq_ready_o,
    input  logic         sq_amo_opnd_valid_i,
    input  sq_amo_opnd_t sq_amo_opnd_i,
    output logic         amo_sq_done_valid_o,
    output amo_sq_done_t amo_sq_done_o,

    // Update pipe
    output logic        amo_up_req_valid_o,
    output amo_up_req_t amo_up_req_o,
    input  logic        up_amo_req_ready_i,
    input  up_amo_rsp_t up_amo_rsp_u5_i,

    // MSHR file
    output logic         amo_mshr_req_valid_o,
    output sb_mshr_req_t amo_mshr_req_o,
    input  logic         mshr_amo_req_ready_i,

    // Hold against snoops
    output amo_hold_t   amo_coh_hold_o,
    input  line_event_t coh_amo_snp_wait_i,
    input  line_event_t up_amo_inv_u4_i,
    input  set_event_t  up_amo_lost_u4_i
);

  // verilog_format: off
  localparam int unsigned HOLD_W       = $clog2(LR_HOLD_CYCLES);
  localparam int unsigned OPND_N       = 3;
  localparam int unsigned OPND_CMP     = 0;
  localparam int unsigned OPND_SWAP_HI = 0;
  localparam int unsigned OPND_CMP_LO  = 1;
  localparam int unsigned OPND_CMP_HI  = 2;
  // verilog_format: on

  typedef enum logic [2:0] {
    ST_IDLE         = 3'd0,
    ST_ATTEMPT      = 3'd1,
    ST_WAIT_RSP     = 3'd2,
    ST_REQUEST      = 3'd3,
    ST_WAIT_INSTALL = 3'd4,
    ST_DONE         = 3'd5
  } amo_state_e;

  amo_state_e              state_q;
  amo_state_e              state_d;
  sq_pos_t                 sq_q;
  amo_op_e                 amo_q;
  size_e                   size_q;
  paddr_t                  pa_q;
  xlen_t                   data_q;
  utag_t                   utag_q;
  atom_kind_e              kind_q;
  line_addr_t              op_line;
  logic                    shared_q;
  logic                    shared_d;
  xlen_t                   result_q;
  xlen_t                   result_d;
  xlen_t                   result_hi_q;
  xlen_t                   result_hi_d;
  logic                    poison_q;
  logic                    poison_d;
  logic                    accept;
  logic                    sc_early_fail;
  logic                    rsp_done;
  logic                    sc_lost;
  logic                    snoop_on_op_line;

  // AMOCAS operands
  xlen_t      [OPND_N-1:0] opnd_q;
  logic       [OPND_N-1:0] opnd_seen_q;
  logic       [OPND_N-1:0] opnd_need;
  logic                    opnd_ready;

  // Reservation
  logic                    resv_valid_q;
  line_addr_t              resv_line_q;
  logic       [HOLD_W-1:0] hold_count_q;
  logic                    snoop_waits;
  logic                    hold_expired;
  logic                    resv_killed;
  logic                    resv_live;
  logic                    resv_open;
  logic                    resv_close;

  assign op_line = pa_q[PA_W-1:LINE_OFF_W];

  // --------------------------------------------------------------------------
  // Acceptance
  // --------------------------------------------------------------------------

  assign amo_sq_ready_o = (state_q == ST_IDLE);
  assign accept = sq_amo_valid_i && amo_sq_ready_o;

  // An SC without a live reservation on its own line fails at once
  assign sc_early_fail = (sq_amo_i.op == MOP_SC) &&
      !(resv_live && (resv_line_q == sq_amo_i.pa[PA_W-1:LINE_OFF_W]));

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      sq_q   <= '0;
      amo_q  <= AMO_SWAP;
      size_q <= SIZE_D;
      pa_q   <= '0;
      data_q <= '0;
      utag_q <= '0;
      kind_q <= ATOM_AMO;
    end else if (accept) begin
      sq_q   <= sq_amo_i.sq;
      amo_q  <= sq_amo_i.amo;
      size_q <= sq_amo_i.size;
      pa_q   <= sq_amo_i.pa;
      data_q <= sq_amo_i.data;
      utag_q <= sq_amo_i.utag;
      case (sq_amo_i.op)
        MOP_LR:  kind_q <= ATOM_LR;
        MOP_SC:  kind_q <= ATOM_SC;
        default: kind_q <= ATOM_AMO;
      endcase
    end
  end

  // --------------------------------------------------------------------------
  // Sequencer
  // --------------------------------------------------------------------------

  assign rsp_done = up_amo_rsp_u5_i.valid &&
      ((state_q == ST_WAIT_RSP) || (state_q == ST_WAIT_INSTALL));

  always_comb begin
    state_d     = state_q;
    shared_d    = shared_q;
    result_d    = result_q;
    result_hi_d = result_hi_q;
    poison_d    = poison_q;

    case (state_q)
      ST_IDLE: begin
        if (accept) begin
          poison_d    = 1'b0;
          result_hi_d = '0;
          if (sc_early_fail) begin
            result_d = xlen_t'(1);
            state_d  = ST_DONE;
          end else begin
            state_d = ST_ATTEMPT;
          end
        end
      end
      ST_ATTEMPT: begin
        if (sc_lost) begin
          result_d = xlen_t'(1);
          state_d  = ST_DONE;
        end else if (amo_up_req_valid_o && up_amo_req_ready_i) begin
          state_d = ST_WAIT_RSP;
        end
      end
      ST_WAIT_RSP, ST_WAIT_INSTALL: begin
        if (up_amo_rsp_u5_i.valid) begin
          if (up_amo_rsp_u5_i.performed) begin
            result_d    = (kind_q == ATOM_SC) ? '0 : up_amo_rsp_u5_i.data;
            result_hi_d = up_amo_rsp_u5_i.data_hi;
            poison_d    = up_amo_rsp_u5_i.poison;
            state_d     = ST_DONE;
          end else if (kind_q == ATOM_SC) begin
            result_d = xlen_t'(1);
            state_d  = ST_DONE;
          end else if (state_q == ST_WAIT_RSP) begin
            shared_d = up_amo_rsp_u5_i.shared;
            state_d  = ST_REQUEST;
          end else begin
            state_d = ST_ATTEMPT;
          end
        end
      end
      // A refused request goes back to the update pipe, because the line
      // may have been installed by the entry that blocked it.
      ST_REQUEST: begin
        state_d = mshr_amo_req_ready_i ? ST_WAIT_INSTALL : ST_ATTEMPT;
      end
      ST_DONE: begin
        state_d = ST_IDLE;
      end
      default: begin
        state_d = ST_IDLE;
      end
    endcase
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q     <= ST_IDLE;
      shared_q    <= 1'b0;
      result_q    <= '0;
      result_hi_q <= '0;
      poison_q    <= 1'b0;
    end else begin
      state_q     <= state_d;
      shared_q    <= shared_d;
      result_q    <= result_d;
      result_hi_q <= result_hi_d;
      poison_q    <= poison_d;
    end
  end

  // --------------------------------------------------------------------------
  // AMOCAS operands
  // --------------------------------------------------------------------------

  // The marks are cleared when the atomic completes rather than when it is
  // accepted, so an operand that arrives with the hand-over is kept.
  for (genvar slot = 0; slot < OPND_N; slot++) begin : g_opnd
    logic opnd_write;

    assign opnd_write = sq_amo_opnd_valid_i && (sq_amo_opnd_i.slot == 2'(slot));

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        opnd_seen_q[slot] <= 1'b0;
      end else if (state_q == ST_DONE) begin
        opnd_seen_q[slot] <= 1'b0;
      end else if (opnd_write) begin
        opnd_seen_q[slot] <= 1'b1;
      end
    end

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        opnd_q[slot] <= '0;
      end else if (opnd_write) begin
        opnd_q[slot] <= sq_amo_opnd_i.data;
      end
    end
  end

  always_comb begin
    opnd_need = '0;
    if ((kind_q == ATOM_AMO) && (amo_q == AMO_CAS)) begin
      opnd_need = (size_q == SIZE_Q) ? '1 : OPND_N'(1);
    end
  end

  assign opnd_ready = ((opnd_seen_q & opnd_need) == opnd_need);

  // --------------------------------------------------------------------------
  // Requests
  // --------------------------------------------------------------------------

  // An SC whose reservation ends before the update pipe takes it fails
  assign sc_lost = (kind_q == ATOM_SC) && !resv_live;

  // An AMO or LR waits until no snoop waits on its line, so that it never
  // starts to hold a line that a snoop has already asked for. An SC goes
  // ahead because its reservation already holds the line.
  assign snoop_on_op_line = coh_amo_snp_wait_i.valid && (coh_amo_snp_wait_i.line == op_line);
  // An AMOCAS also waits for every operand entry of its group
  assign amo_up_req_valid_o = (state_q == ST_ATTEMPT) && !sc_lost && opnd_ready &&
      ((kind_q == ATOM_SC) || !snoop_on_op_line);

  always_comb begin
    amo_up_req_o.kind    = kind_q;
    amo_up_req_o.amo     = amo_q;
    amo_up_req_o.size    = size_q;
    amo_up_req_o.pa      = pa_q;
    amo_up_req_o.data    = data_q;
    amo_up_req_o.data_hi = opnd_q[OPND_SWAP_HI];
    amo_up_req_o.cmp     = (size_q == SIZE_Q) ? opnd_q[OPND_CMP_LO] : opnd_q[OPND_CMP];
    amo_up_req_o.cmp_hi  = opnd_q[OPND_CMP_HI];
  end

  assign amo_mshr_req_valid_o   = (state_q == ST_REQUEST);
  assign amo_mshr_req_o.line    = op_line;
  assign amo_mshr_req_o.upgrade = shared_q;
  assign amo_mshr_req_o.head    = 1'b1;
  assign amo_mshr_req_o.utag    = utag_q;

  // --------------------------------------------------------------------------
  // Completion
  // --------------------------------------------------------------------------

  always_comb begin
    amo_sq_done_valid_o     = (state_q == ST_DONE);
    amo_sq_done_o.sq        = sq_q;
    amo_sq_done_o.data      = result_q;
    amo_sq_done_o.data_hi   = result_hi_q;
    amo_sq_done_o.exc.valid = poison_q;
    amo_sq_done_o.exc.cause = (kind_q == ATOM_LR) ? CAUSE_LD_ACCESS : CAUSE_ST_ACCESS;
    amo_sq_done_o.exc.tval  = xlen_t'(pa_q);
  end

  // --------------------------------------------------------------------------
  // Reservation
  // --------------------------------------------------------------------------

  assign snoop_waits = coh_amo_snp_wait_i.valid && (coh_amo_snp_wait_i.line == resv_line_q);
  assign hold_expired = snoop_waits && (hold_count_q == HOLD_W'(LR_HOLD_CYCLES - 1));
  assign resv_killed = (up_amo_inv_u4_i.valid && (up_amo_inv_u4_i.line == resv_line_q)) ||
      (up_amo_lost_u4_i.valid && (up_amo_lost_u4_i.set == resv_line_q[SET_W-1:0]));
  assign resv_live = resv_valid_q && !hold_expired && !resv_killed;

  // A new AMO or LR drops the old reservation, and an SC consumes it
  assign resv_close = hold_expired || resv_killed ||
      (accept && (sq_amo_i.op != MOP_SC || sc_early_fail)) ||
      (rsp_done && (kind_q == ATOM_SC));

  // The reservation opens only if no snoop is already waiting on the line
  assign resv_open = rsp_done && (kind_q == ATOM_LR) && up_amo_rsp_u5_i.performed &&
      !up_amo_rsp_u5_i.poison && !snoop_on_op_line;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      resv_valid_q <= 1'b0;
      resv_line_q  <= '0;
      hold_count_q <= '0;
    end else begin
      if (resv_open) begin
        resv_valid_q <= 1'b1;
        resv_line_q  <= op_line;
        hold_count_q <= '0;
      end else if (resv_close) begin
        resv_valid_q <= 1'b0;
        hold_count_q <= '0;
      end else if (resv_valid_q && snoop_waits) begin
        hold_count_q <= hold_count_q + 1'b1;
      end
    end
  end

  // --------------------------------------------------------------------------
  // Hold
  // --------------------------------------------------------------------------

  // An AMO in flight holds its line only for the update-pipe operation, so the
  // hold never spans an ownership request. An SC holds only through its
  // reservation, so a snoop is never held past the reservation's limit.
  //
  // The line is driven while the hold is off, because the snoop buffer
  // reports a waiting snoop for this line whether or not it is held.
  always_comb begin
    amo_coh_hold_o      = '0;
    amo_coh_hold_o.line = op_line;
    if (resv_valid_q) begin
      amo_coh_hold_o.valid = 1'b1;
      amo_coh_hold_o.line  = resv_line_q;
      amo_coh_hold_o.lr    = 1'b1;
    end else if ((state_q == ST_WAIT_RSP) && (kind_q == ATOM_AMO)) begin
      amo_coh_hold_o.valid = 1'b1;
    end
  end

endmodule
