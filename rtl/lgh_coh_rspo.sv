// ----------------------------------------------------------------------------
// lgh_coh_rspo.sv
// Response-out arbiter and CompAck queue
// ----------------------------------------------------------------------------

module lgh_coh_rspo
  import lgh_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    // CompAck credit, reserved in U0 and used in U5
    input  logic        credit_i,
    output logic        compack_ready_o,
    input  logic        compack_reserve_i,
    input  mshr_event_t up_coh_compack_u5_i,

    // Beat sources
    input  logic       snoop_valid_i,
    input  home_rspo_t snoop_beat_i,
    input  logic       wb_valid_i,
    input  home_rspo_t wb_beat_i,
    output logic       wb_taken_o,

    // Home
    output logic       coh_home_rspo_valid_o,
    output home_rspo_t coh_home_rspo_o,

    // CompAck on the wires
    output mshr_event_t compack_sent_o
);

  // verilog_format: off
  localparam int unsigned COMPACK_N = 8;
  localparam int unsigned COMPACK_W = $clog2(COMPACK_N);
  localparam int unsigned OWED_W    = $clog2(COMPACK_N + 1);
  // verilog_format: on

  // CompAck queue
  mshr_idx_t                  compack_mshr_q[COMPACK_N];
  line_addr_t                 compack_line_q[COMPACK_N];
  logic       [COMPACK_W-1:0] head_q;
  logic       [COMPACK_W-1:0] tail_q;
  logic       [   OWED_W-1:0] count_q;
  logic       [   OWED_W-1:0] owed_q;
  logic       [ CREDIT_W-1:0] credit_q;
  logic                       compack_push;
  logic                       compack_send;

  // Output
  logic                       send;
  home_rspo_t                 beat;
  logic                       valid_q;
  home_rspo_t                 beat_q;

  // --------------------------------------------------------------------------
  // CompAck credit and queue
  // --------------------------------------------------------------------------

  // A reservation also holds a queue slot until its CompAck leaves, so the
  // queue cannot overflow while snoop answers hold the wires.
  assign compack_ready_o = (credit_q != '0) && (owed_q != OWED_W'(COMPACK_N));
  assign compack_push    = up_coh_compack_u5_i.valid;
  assign compack_send    = !snoop_valid_i && (count_q != '0);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      credit_q <= '0;
    end else if (credit_i || compack_reserve_i) begin
      credit_q <= credit_q + CREDIT_W'(credit_i) - CREDIT_W'(compack_reserve_i);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      owed_q  <= '0;
      count_q <= '0;
      head_q  <= '0;
      tail_q  <= '0;
    end else begin
      if (compack_reserve_i || compack_send) begin
        owed_q <= owed_q + OWED_W'(compack_reserve_i) - OWED_W'(compack_send);
      end
      if (compack_push || compack_send) begin
        count_q <= count_q + OWED_W'(compack_push) - OWED_W'(compack_send);
      end
      if (compack_push) begin
        tail_q <= tail_q + 1'b1;
      end
      if (compack_send) begin
        head_q <= head_q + 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (compack_push) begin
      compack_mshr_q[tail_q] <= up_coh_compack_u5_i.mshr;
      compack_line_q[tail_q] <= up_coh_compack_u5_i.line;
    end
  end

  // --------------------------------------------------------------------------
  // Beat select
  // --------------------------------------------------------------------------

  // Snoop answers win every beat boundary, then CompAck, then WbData
  assign wb_taken_o = wb_valid_i && !snoop_valid_i && !compack_send;
  assign send       = snoop_valid_i || compack_send || wb_valid_i;

  always_comb begin
    if (snoop_valid_i) begin
      beat = snoop_beat_i;
    end else if (compack_send) begin
      beat      = '0;
      beat.msg  = RSPO_COMP_ACK;
      beat.line = compack_line_q[head_q];
      beat.tag  = home_tag_t'(compack_mshr_q[head_q]);
    end else begin
      beat = wb_beat_i;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q <= 1'b0;
      beat_q  <= '0;
    end else begin
      valid_q <= send;
      if (send) begin
        beat_q <= beat;
      end
    end
  end

  assign coh_home_rspo_valid_o = valid_q;
  assign coh_home_rspo_o       = beat_q;

  // CompAck on the wires, which lets its MSHR retire
  assign compack_sent_o.valid  = valid_q && (beat_q.msg == RSPO_COMP_ACK);
  assign compack_sent_o.mshr   = mshr_idx_t'(beat_q.tag);
  assign compack_sent_o.line   = beat_q.line;

endmodule
