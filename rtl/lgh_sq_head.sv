// ----------------------------------------------------------------------------
// lgh_sq_head.sv
// Store queue head hand-off and ordering operations
// ----------------------------------------------------------------------------

module lgh_sq_head
  import lgh_pkg::*;
#(
    localparam int unsigned OPND_N = 3
) (
    input logic clk_i,
    input logic rst_ni,

    // Head entry
    input  sq_pos_t  head_pos_i,
    input  sq_head_t head_entry_i,
    input  logic     head_committed_i,
    output logic     head_depart_o,

    // Entry behind the head, leaving with it as a pair
    /* verilator lint_off UNUSEDSIGNAL */
    input sq_head_t behind_entry_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic     head_pair_i,

    // AMOCAS group of the head
    input logic                 head_group_data_i,
    input rob_id_t [OPND_N-1:0] head_group_rob_id_i,

    // Store buffer
    output logic   sq_sb_valid_o,
    output sq_sb_t sq_sb_o,
    input  logic   sb_sq_ready_i,
    input  logic   sb_sq_empty_i,

    // Ordering operations
    output logic         sq_amo_valid_o,
    output sq_amo_t      sq_amo_o,
    input  logic         amo_sq_ready_i,
    input  logic         amo_sq_done_valid_i,
    input  amo_sq_done_t amo_sq_done_i,
    output sfence_req_t  sq_tlb_sfence_o,
    input  logic         tlb_sq_sfence_done_i,
    output logic         sq_core_ord_done_valid_o,
    output ord_done_t    sq_core_ord_done_o
);

  localparam int unsigned VPN_LO = PAGE_OFF_W - WORD_OFF_W;

  function automatic sq_pos_t pos_next(sq_pos_t pos);
    sq_pos_t result;
    result = pos;
    if (pos.idx == SQ_IDX_W'(SQ_N - 1)) begin
      result.idx  = '0;
      result.wrap = ~pos.wrap;
    end else begin
      result.idx = pos.idx + 1'b1;
    end
    return result;
  endfunction

  typedef enum logic [1:0] {
    HEAD_IDLE        = 2'd0,
    HEAD_AMO_WAIT    = 2'd1,
    HEAD_SFENCE_WAIT = 2'd2
  } head_state_e;

  head_state_e              head_state_q;
  logic                     head_half_q;
  logic                     ord_done_valid_q;
  ord_done_t                ord_done_q;
  logic        [       1:0] report_count_q;
  rob_id_t     [OPND_N-1:0] report_rob_id_q;
  sq_pos_t                  report_pos_q;
  xlen_t                    report_data_q;

  // --------------------------------------------------------------------------
  // Readiness
  // --------------------------------------------------------------------------

  logic                     head_operands;
  logic                     head_store_ready;
  logic                     head_order_ready;
  logic                     head_handoff;
  logic                     head_second;
  logic                     store_depart;
  logic                     order_complete;
  logic                     sfence_valid;

  always_comb begin
    case (head_entry_i.op)
      MOP_LR: head_operands = head_entry_i.addr_valid;
      MOP_AMO:
      head_operands = head_entry_i.addr_valid && head_entry_i.data_valid && head_group_data_i;
      MOP_SC: head_operands = head_entry_i.addr_valid && head_entry_i.data_valid;
      MOP_SFENCE:
      head_operands = (!head_entry_i.sfence_va || head_entry_i.addr_valid) &&
          (!head_entry_i.sfence_asid || head_entry_i.data_valid);
      default: head_operands = 1'b1;
    endcase
  end

  assign head_store_ready = head_entry_i.valid && head_committed_i &&
      (head_entry_i.op == MOP_STORE) && head_entry_i.addr_valid && head_entry_i.data_valid &&
      !head_entry_i.faulted;
  // The operand entries of a completed AMOCAS report first
  assign head_order_ready = head_entry_i.valid && head_committed_i &&
      (head_entry_i.op != MOP_STORE) && sb_sq_empty_i && head_operands && !head_entry_i.faulted &&
      (report_count_q == '0);
  assign head_handoff = head_store_ready && sb_sq_ready_i;
  assign head_second = head_entry_i.split && head_half_q;
  assign store_depart = head_handoff && (!head_entry_i.split || head_half_q);

  // --------------------------------------------------------------------------
  // Store buffer hand-off
  // --------------------------------------------------------------------------

  // A split store goes in two cycles. The second store of a pair is zero
  // unless it leaves, so the offer changes only by a pair forming.
  assign sq_sb_valid_o = head_store_ready;
  assign sq_sb_o = '{
          pa: head_second ? head_entry_i.second_pa : head_entry_i.pa[PA_W-1:WORD_OFF_W],
          va: head_second ? head_entry_i.next_va : head_entry_i.va,
          mask: head_second ? head_entry_i.second_mask : head_entry_i.mask,
          data: head_entry_i.data,
          pair: head_pair_i,
          pair_pa: head_pair_i ? behind_entry_i.pa[PA_W-1:WORD_OFF_W] : '0,
          pair_va: head_pair_i ? behind_entry_i.va : '0,
          pair_mask: head_pair_i ? behind_entry_i.mask : '0,
          pair_data: head_pair_i ? behind_entry_i.data : '0
      };

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      head_half_q <= 1'b0;
    end else if (head_handoff) begin
      head_half_q <= head_entry_i.split && !head_half_q;
    end
  end

  // --------------------------------------------------------------------------
  // Atomic and SFENCE.VMA requests
  // --------------------------------------------------------------------------

  assign sq_amo_valid_o = (head_state_q == HEAD_IDLE) && head_order_ready &&
      (head_entry_i.op inside {MOP_AMO, MOP_LR, MOP_SC});
  assign sq_amo_o = '{
          sq: head_pos_i,
          rob_id: head_entry_i.rob_id,
          op: head_entry_i.op,
          amo: head_entry_i.amo,
          size: head_entry_i.size,
          pa: head_entry_i.pa,
          data: head_entry_i.data,
          utag: '{valid: 1'b1, hash: utag_hash({head_entry_i.va, WORD_OFF_W'(0)})}
      };

  assign sfence_valid = (head_state_q == HEAD_IDLE) && head_order_ready &&
      (head_entry_i.op == MOP_SFENCE);
  assign sq_tlb_sfence_o = '{
          valid: sfence_valid,
          all_va: !head_entry_i.sfence_va,
          all_asid: !head_entry_i.sfence_asid,
          vpn: head_entry_i.va[VPN_LO+:VPN_W],
          asid: head_entry_i.data[ASID_W-1:0]
      };

  // --------------------------------------------------------------------------
  // Completion
  // --------------------------------------------------------------------------

  head_state_e head_state_next;
  ord_done_t   ord_done_next;
  logic        group_complete;
  logic        report;

  always_comb begin
    head_state_next = head_state_q;
    order_complete = 1'b0;
    ord_done_next = '{
        rob_id: head_entry_i.rob_id,
        sq: head_pos_i,
        data: '0,
        exc: '0,
        refetch: 1'b0
    };
    case (head_state_q)
      HEAD_AMO_WAIT: begin
        if (amo_sq_done_valid_i) begin
          order_complete     = 1'b1;
          head_state_next    = HEAD_IDLE;
          ord_done_next.data = amo_sq_done_i.data;
          ord_done_next.exc  = amo_sq_done_i.exc;
        end
      end
      HEAD_SFENCE_WAIT: begin
        if (tlb_sq_sfence_done_i) begin
          order_complete        = 1'b1;
          head_state_next       = HEAD_IDLE;
          ord_done_next.refetch = 1'b1;
        end
      end
      default: begin
        if (head_order_ready) begin
          case (head_entry_i.op)
            MOP_FENCE:  order_complete = 1'b1;
            MOP_SFENCE: head_state_next = HEAD_SFENCE_WAIT;
            default:    if (amo_sq_ready_i) head_state_next = HEAD_AMO_WAIT;
          endcase
        end
      end
    endcase
  end

  assign head_depart_o = store_depart || order_complete;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      head_state_q     <= HEAD_IDLE;
      ord_done_valid_q <= 1'b0;
    end else begin
      head_state_q     <= head_state_next;
      ord_done_valid_q <= order_complete || report;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ord_done_q <= '0;
    end else if (order_complete) begin
      ord_done_q <= ord_done_next;
    end else if (report) begin
      ord_done_q <= '{
          rob_id: report_rob_id_q[0],
          sq: report_pos_q,
          data: report_data_q,
          exc: '0,
          refetch: 1'b0
      };
    end
  end

  // --------------------------------------------------------------------------
  // Operand entry reports
  // --------------------------------------------------------------------------

  // The group has left the queue when its AMOCAS completes, so the ROB IDs
  // of its operand entries are kept here. They report one a cycle after the
  // AMOCAS, and the first operand entry of a Q carries the high doubleword.
  assign group_complete = order_complete && (head_state_q == HEAD_AMO_WAIT) &&
      (head_entry_i.opnd_count != '0);
  assign report = report_count_q != '0;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      report_count_q <= '0;
    end else if (group_complete) begin
      report_count_q <= head_entry_i.opnd_count;
    end else if (report) begin
      report_count_q <= report_count_q - 2'd1;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      report_rob_id_q <= '0;
      report_pos_q    <= '0;
      report_data_q   <= '0;
    end else if (group_complete) begin
      report_rob_id_q <= head_group_rob_id_i;
      report_pos_q    <= pos_next(head_pos_i);
      report_data_q   <= (head_entry_i.size == SIZE_Q) ? amo_sq_done_i.data_hi : '0;
    end else if (report) begin
      report_rob_id_q <= report_rob_id_q >> ROB_ID_W;
      report_pos_q    <= pos_next(report_pos_q);
      report_data_q   <= '0;
    end
  end

  assign sq_core_ord_done_valid_o = ord_done_valid_q;
  assign sq_core_ord_done_o       = ord_done_q;

  // The atomic unit answers only for the head, so its echoed position is
  // left to the checker.
  /* verilator lint_off UNUSEDSIGNAL */
  logic unused_inputs;
  assign unused_inputs = ^amo_sq_done_i.sq;
  /* verilator lint_on UNUSEDSIGNAL */

endmodule
