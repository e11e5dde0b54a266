// ----------------------------------------------------------------------------
// lgh_prefetch.sv
// Stride prefetcher with sixteen page-keyed streams
// ----------------------------------------------------------------------------

module lgh_prefetch
  import lgh_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    // Registers
    input  logic     regs_pf_enable_i,
    input  pf_cfg_t  regs_pf_cfg_i,
    output pf_stat_t pf_regs_stat_o,

    // Demand accesses
    input pf_access_t [PF_ACCESS_N-1:0] lsu_pf_access_i,

    // Update pipe and MSHR file
    output logic         pf_up_req_valid_o,
    output pf_req_t      pf_up_req_o,
    input  logic         up_pf_req_ready_i,
    input  pf_mshr_req_t up_mshr_pf_req_u2_i,
    input  logic         mshr_up_pf_ready_i,
    input  line_event_t  up_pf_inv_u4_i
);

  // verilog_format: off
  localparam int unsigned STREAM_W = $clog2(PF_STREAMS);
  localparam int unsigned USEFUL_W = $clog2(PF_USEFUL_N);
  localparam int unsigned INDEX_W  = PF_PAGE_LINES_W;
  localparam int unsigned STRIDE_W = INDEX_W + 1;
  localparam int unsigned SUM_W    = INDEX_W + 2;
  localparam int unsigned PAGE_W   = LINE_W - INDEX_W;
  localparam int unsigned ACCESS_W = $clog2(PF_ACCESS_N);
  // verilog_format: on

  typedef logic [INDEX_W-1:0] index_t;
  typedef logic signed [STRIDE_W-1:0] stride_t;
  typedef logic [PAGE_W-1:0] page_t;
  typedef logic [STREAM_W-1:0] stream_idx_t;
  typedef logic [ACCESS_W-1:0] access_idx_t;

  typedef struct packed {
    logic       valid;
    page_t      page;
    index_t     last;
    stride_t    stride;
    logic       confirmed;
    logic       write;
    logic       next_ok;
    index_t     next;
    logic [3:0] lead;
    logic [2:0] plan;
    // µtag of the latest training access that had one. A stream lives in
    // one 4 KiB physical page and issues only inside it (next_ok), so every
    // prefetch shares the virtual page, and the hash, of its training access.
    utag_t      utag;
  } stream_t;

  // Next line index one stride on, and whether it stays in the page
  function automatic logic [SUM_W-1:0] step(index_t index, stride_t stride);
    return {2'b00, index} + {{(SUM_W - STRIDE_W) {stride[STRIDE_W-1]}}, stride};
  endfunction

  // --------------------------------------------------------------------------
  // Access capture
  // --------------------------------------------------------------------------

  pf_access_t [PF_ACCESS_N-1:0] access_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      access_q <= '0;
    end else begin
      access_q <= lsu_pf_access_i;
    end
  end

  // --------------------------------------------------------------------------
  // Training pick
  // --------------------------------------------------------------------------

  // The sources take turns, starting after the one picked last
  access_idx_t turn_q;
  access_idx_t train_idx;
  logic        train_valid;
  pf_access_t  train;

  always_comb begin
    train_valid = 1'b0;
    train_idx   = turn_q;
    for (int rank = PF_ACCESS_N - 1; rank >= 0; rank--) begin
      logic        [ACCESS_W:0] position;
      access_idx_t              candidate;
      position = {1'b0, turn_q} + (ACCESS_W + 1)'(rank);
      candidate = (position >= (ACCESS_W + 1)'(PF_ACCESS_N)) ?
          access_idx_t'(position - (ACCESS_W + 1)'(PF_ACCESS_N)) : access_idx_t'(position);
      if (access_q[candidate].valid) begin
        train_valid = 1'b1;
        train_idx   = candidate;
      end
    end
    train       = access_q[train_idx];
    train_valid = train_valid && regs_pf_enable_i;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      turn_q <= '0;
    end else if (train_valid) begin
      turn_q <= (train_idx == access_idx_t'(PF_ACCESS_N - 1)) ? '0 : train_idx + 1'b1;
    end
  end

  // --------------------------------------------------------------------------
  // Stream table
  // --------------------------------------------------------------------------

  stream_t     [PF_STREAMS-1:0] stream_q;
  stream_t     [PF_STREAMS-1:0] stream_d;
  logic        [PF_STREAMS-1:0] stream_hit;
  logic        [PF_STREAMS-1:0] stream_ready;
  stream_idx_t                  replace_q;
  stream_idx_t                  issue_idx;
  logic                         issue_found;
  logic                         issue_take;
  page_t                        train_page;
  index_t                       train_index;
  logic                         config_on;

  assign train_page  = train.line[LINE_W-1:INDEX_W];
  assign train_index = train.line[INDEX_W-1:0];
  assign config_on   = (regs_pf_cfg_i.distance != '0) && (regs_pf_cfg_i.degree != '0);

  always_comb begin
    for (int stream = 0; stream < PF_STREAMS; stream++) begin
      stream_hit[stream] = stream_q[stream].valid && (stream_q[stream].page == train_page);
      stream_ready[stream] = stream_q[stream].valid && stream_q[stream].confirmed &&
          stream_q[stream].next_ok && (stream_q[stream].plan != '0) &&
          (stream_q[stream].lead < regs_pf_cfg_i.distance);
    end
  end

  // Lowest ready stream
  always_comb begin
    issue_found = 1'b0;
    issue_idx   = '0;
    for (int stream = PF_STREAMS - 1; stream >= 0; stream--) begin
      if (stream_ready[stream]) begin
        issue_found = 1'b1;
        issue_idx   = stream_idx_t'(stream);
      end
    end
  end

  // Issue advances the stream first, and training applies on top of it
  always_comb begin
    for (int stream = 0; stream < PF_STREAMS; stream++) begin
      stream_t             entry;
      logic    [SUM_W-1:0] sum;
      stride_t             delta;
      logic    [      3:0] lead_left;

      entry = stream_q[stream];

      if (issue_take && (issue_idx == stream_idx_t'(stream))) begin
        sum           = step(entry.next, entry.stride);
        entry.next    = sum[INDEX_W-1:0];
        entry.next_ok = sum[SUM_W-1:INDEX_W] == '0;
        entry.lead    = entry.lead + 1'b1;
        entry.plan    = entry.plan - 1'b1;
      end

      delta = stride_t'({1'b0, train_index}) - stride_t'({1'b0, entry.last});
      lead_left = (entry.lead == '0) ? '0 : entry.lead - 1'b1;
      sum = step(train_index, entry.stride);

      if (train_valid && stream_hit[stream]) begin
        if (delta != '0) begin
          if (entry.confirmed || (delta == entry.stride)) begin
            if (delta == entry.stride) begin
              entry.confirmed = 1'b1;
              entry.plan = regs_pf_cfg_i.degree;
              entry.lead = lead_left;
              if (entry.lead == '0) begin
                entry.next    = sum[INDEX_W-1:0];
                entry.next_ok = sum[SUM_W-1:INDEX_W] == '0;
              end
            end else begin
              entry.stride    = delta;
              entry.confirmed = 1'b0;
              entry.plan      = '0;
              entry.lead      = '0;
              entry.next_ok   = 1'b0;
            end
          end else begin
            entry.stride = delta;
          end
          entry.last = train_index;
        end
        entry.write = entry.write | train.store;
        if (train.utag.valid) entry.utag = train.utag;
      end else if (train_valid && !(|stream_hit) && (replace_q == stream_idx_t'(stream))) begin
        entry = '{
            valid: 1'b1,
            page: train_page,
            last: train_index,
            stride: '0,
            confirmed: 1'b0,
            write: train.store,
            next_ok: 1'b0,
            next: '0,
            lead: '0,
            plan: '0,
            utag: train.utag
        };
      end

      stream_d[stream] = entry;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      stream_q  <= '0;
      replace_q <= '0;
    end else begin
      stream_q <= stream_d;
      if (train_valid && !(|stream_hit)) replace_q <= replace_q + 1'b1;
    end
  end

  // --------------------------------------------------------------------------
  // Request register
  // --------------------------------------------------------------------------

  logic    req_valid_q;
  pf_req_t req_q;

  assign issue_take = issue_found && regs_pf_enable_i && config_on &&
      (!req_valid_q || up_pf_req_ready_i);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      req_valid_q <= 1'b0;
      req_q       <= '0;
    end else begin
      if (issue_take) begin
        req_valid_q <= 1'b1;
        req_q.line  <= {stream_q[issue_idx].page, stream_q[issue_idx].next};
        req_q.write <= stream_q[issue_idx].write;
        req_q.utag  <= stream_q[issue_idx].utag;
      end else if (up_pf_req_ready_i) begin
        req_valid_q <= 1'b0;
      end
    end
  end

  assign pf_up_req_valid_o = req_valid_q;
  assign pf_up_req_o       = req_q;

  // --------------------------------------------------------------------------
  // Outcome counters
  // --------------------------------------------------------------------------

  logic prefetch_u2;
  logic issued_u2;

  assign prefetch_u2 = up_mshr_pf_req_u2_i.valid && !up_mshr_pf_req_u2_i.probe;
  assign issued_u2   = prefetch_u2 && up_mshr_pf_req_u2_i.ask && mshr_up_pf_ready_i;

  // --------------------------------------------------------------------------
  // Useful candidates
  // --------------------------------------------------------------------------

  logic       [PF_USEFUL_N-1:0] useful_valid_q;
  line_addr_t [PF_USEFUL_N-1:0] useful_line_q;
  logic       [   USEFUL_W-1:0] useful_ptr_q;
  logic       [PF_USEFUL_N-1:0] useful_hit;
  logic       [PF_USEFUL_N-1:0] useful_gone;
  logic       [            2:0] useful_count;

  always_comb begin
    for (int entry = 0; entry < PF_USEFUL_N; entry++) begin
      useful_hit[entry] = 1'b0;
      for (int source = 0; source < PF_ACCESS_N; source++) begin
        if (access_q[source].valid && (access_q[source].line == useful_line_q[entry])) begin
          useful_hit[entry] = useful_valid_q[entry];
        end
      end
      useful_gone[entry] = useful_valid_q[entry] && up_pf_inv_u4_i.valid &&
          (up_pf_inv_u4_i.line == useful_line_q[entry]);
    end
    useful_count = 3'($countones(useful_hit));
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      useful_valid_q <= '0;
      useful_ptr_q   <= '0;
    end else begin
      for (int entry = 0; entry < PF_USEFUL_N; entry++) begin
        if (issued_u2 && (useful_ptr_q == USEFUL_W'(entry))) begin
          useful_valid_q[entry] <= 1'b1;
        end else if (useful_hit[entry] || useful_gone[entry]) begin
          useful_valid_q[entry] <= 1'b0;
        end
      end
      if (issued_u2) useful_ptr_q <= useful_ptr_q + 1'b1;
    end
  end

  always_ff @(posedge clk_i) begin
    for (int entry = 0; entry < PF_USEFUL_N; entry++) begin
      if (issued_u2 && (useful_ptr_q == USEFUL_W'(entry))) begin
        useful_line_q[entry] <= up_mshr_pf_req_u2_i.line;
      end
    end
  end

  // --------------------------------------------------------------------------
  // Counter events
  // --------------------------------------------------------------------------

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pf_regs_stat_o <= '0;
    end else begin
      pf_regs_stat_o.issued  <= {1'b0, issued_u2};
      pf_regs_stat_o.dropped <= {1'b0, prefetch_u2 && !issued_u2};
      pf_regs_stat_o.useful  <= useful_count;
    end
  end

  // The request message and the picked access's valid are settled elsewhere
  /* verilator lint_off UNUSEDSIGNAL */
  logic unused_inputs;
  assign unused_inputs = ^{up_mshr_pf_req_u2_i.msg, train.valid};
  /* verilator lint_on UNUSEDSIGNAL */

endmodule
