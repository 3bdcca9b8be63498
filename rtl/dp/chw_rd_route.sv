// Routes decoded read bursts of one pseudo channel by tag. ROB halves are
// paired into lines in a small table of flops and leave through a two-entry
// completion queue, one line per cycle into the ROB's only write port, with
// the poison of each half kept apart for the beats that read only one. RMW
// fills and training reads share a RAM queue, one half per cycle. Each burst
// with an error gives one event report. Reports leave one per cycle, and two of
// one cycle that find no room for both share an entry with a count per class.
module chw_rd_route
  import chw_pkg::*;
  import chw_dp_pkg::*;
(
    input  logic                               clk,
    input  logic                               rst_n,
    input  logic           [              1:0] burst_valid,
    input  burst_dq_t      [              1:0] burst_data,
    input  logic           [              1:0] burst_error,
    input  logic           [              1:0] burst_corrected,
    input  logic           [              1:0] burst_uncorrectable,
    input  rd_burst_info_t [              1:0] burst_info,
    input  burst_ecc_t     [              1:0] burst_ecc,
    output logic                               rdp_axi_rob_valid,
    output qidx_t                              rdp_axi_rob_row,
    output logic           [AXI_DATA_BITS-1:0] rdp_axi_rob_data,
    output line_halves_t                       rdp_axi_rob_poison,
    output logic                               rdp_fill_valid,
    output qidx_t                              rdp_fill_row,
    output logic                               rdp_fill_half,
    output logic           [BURST_BYTES*8-1:0] rdp_fill_data,
    output logic                               rdp_fill_uncorrectable,
    output logic                               rdp_train_valid,
    output qidx_t                              rdp_train_index,
    output logic           [BURST_BYTES*8-1:0] rdp_train_data,
    output burst_ecc_t                         rdp_train_ecc,
    output logic                               rdp_train_error,
    output rd_events_t                         rdp_csr_events,
    output logic                               route_busy
);

  typedef struct packed {
    qidx_t index;
    logic half;
    logic poison;
    burst_dq_t data;
  } assembly_t;

  typedef struct packed {
    qidx_t index;
    logic [AXI_DATA_BITS-1:0] data;
    line_halves_t poison;
  } completion_t;

  typedef struct packed {
    tag_dest_e dest;
    qidx_t index;
    logic half;
    burst_dq_t data;
    burst_ecc_t ecc;
    logic uncorrectable;
    logic error;
  } half_entry_t;

  // Line assembly
  logic [1:0] is_rob;
  logic pair;
  logic [1:0][ASSEMBLY_ENTRIES-1:0] hit;
  logic [1:0] hit_any;
  logic [1:0] allocate;
  logic [ASSEMBLY_ENTRIES-1:0] free_entry;
  logic [1:0][ASSEMBLY_ENTRIES-1:0] allocate_entry;
  assembly_t [1:0] hit_data;
  logic [ASSEMBLY_ENTRIES-1:0] entry_valid_q;
  assembly_t [ASSEMBLY_ENTRIES-1:0] entry_q;

  // Queues
  logic [1:0] completion_push;
  completion_t [1:0] completion_push_data;
  // The completion and event queues drain one entry per cycle, so their
  // second heads are unused
  /* verilator lint_off UNUSEDSIGNAL */
  logic [1:0] completion_head_valid;
  completion_t [1:0] completion_head;
  /* verilator lint_on UNUSEDSIGNAL */
  logic [$clog2(COMPLETION_DEPTH+1)-1:0] completion_count;
  logic [1:0] is_half;
  logic [1:0] half_push;
  half_entry_t [1:0] half_push_data;
  half_entry_t [1:0] half_entry;
  logic half_out_valid;
  half_entry_t half_out;
  logic [$clog2(HALF_QUEUE_DEPTH+1)-1:0] half_count;

  // Events
  rd_events_t [1:0] lane_events;
  logic [1:0] lane_event;
  rd_events_t merged_events;
  logic [1:0] event_push;
  rd_events_t [1:0] event_push_data;
  /* verilator lint_off UNUSEDSIGNAL */
  logic [1:0] event_head_valid;
  rd_events_t [1:0] event_head;
  /* verilator lint_on UNUSEDSIGNAL */
  logic [$clog2(EVENT_DEPTH+1)-1:0] event_count;

  function automatic logic [AXI_DATA_BITS-1:0] join_halves(input logic half, input burst_dq_t data,
                                                           input burst_dq_t other);
    return half ? {data, other} : {other, data};
  endfunction

  function automatic line_halves_t join_poison(input logic half, input logic poison,
                                               input logic other);
    return half ? {poison, other} : {other, poison};
  endfunction

  // Thermometer count of two lane reports
  function automatic event_count_t count_both(input logic first, input logic second);
    return {first && second, first || second};
  endfunction

  function automatic logic [ASSEMBLY_ENTRIES-1:0] lowest_set(
      input logic [ASSEMBLY_ENTRIES-1:0] vector);
    return vector & (~vector + 1'b1);
  endfunction

  // Pairing. Both halves of a line in one cycle bypass the table.
  always_comb begin
    for (int i = 0; i < 2; i++) begin
      is_rob[i] = burst_valid[i] && (burst_info[i].tag.dest == TAG_ROB);
    end
    pair = is_rob[0] && is_rob[1] && (burst_info[0].tag.index == burst_info[1].tag.index);

    for (int i = 0; i < 2; i++) begin
      hit_data[i] = '0;
      for (int entry = 0; entry < ASSEMBLY_ENTRIES; entry++) begin
        hit[i][entry] = is_rob[i] && !pair && entry_valid_q[entry]
            && (entry_q[entry].index == burst_info[i].tag.index);
        if (hit[i][entry]) hit_data[i] |= entry_q[entry];
      end
      hit_any[i]  = |hit[i];
      allocate[i] = is_rob[i] && !pair && !hit_any[i];
    end

    // A line that completes frees its entry for a first half in the same
    // cycle, because a window slot can be refilled and granted meanwhile
    free_entry = ~entry_valid_q | hit[0] | hit[1];
    allocate_entry[0] = allocate[0] ? lowest_set(free_entry) : '0;
    allocate_entry[1] = allocate[1] ? lowest_set(free_entry & ~allocate_entry[0]) : '0;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) entry_valid_q <= '0;
    else
      entry_valid_q <= (entry_valid_q & ~hit[0] & ~hit[1]) | allocate_entry[0] | allocate_entry[1];
  end

  always_ff @(posedge clk) begin
    for (int entry = 0; entry < ASSEMBLY_ENTRIES; entry++) begin
      for (int i = 0; i < 2; i++) begin
        if (allocate_entry[i][entry]) begin
          entry_q[entry] <= '{
              index: burst_info[i].tag.index,
              half: burst_info[i].tag.half,
              poison: burst_uncorrectable[i],
              data: burst_data[i]
          };
        end
      end
    end
  end

  // Completed lines, in burst order. A line goes to the ROB in the cycle it
  // completes when the queue is empty, to keep the idle read latency.
  always_comb begin
    logic push_index;
    push_index = 1'b0;
    completion_push = '0;
    completion_push_data = '0;
    if (pair) begin
      completion_push[0] = 1'b1;
      completion_push_data[0] = '{
          index: burst_info[0].tag.index,
          data: join_halves(burst_info[0].tag.half, burst_data[0], burst_data[1]),
          poison:
          join_poison
          (
            burst_info[0].tag.half, burst_uncorrectable[0], burst_uncorrectable[1]
          )
      };
    end else begin
      for (int i = 0; i < 2; i++) begin
        // Completed lines take the queue inputs in order, from input 0
        push_index = (i == 1) && hit_any[0];
        if (hit_any[i]) begin
          completion_push[push_index] = 1'b1;
          completion_push_data[push_index] = '{
              index: burst_info[i].tag.index,
              data: join_halves(burst_info[i].tag.half, burst_data[i], hit_data[i].data),
              poison:
              join_poison
              (
                burst_info[i].tag.half, burst_uncorrectable[i], hit_data[i].poison
              )
          };
        end
      end
    end
  end

  chw_dp_queue #(
      .WIDTH       ($bits(completion_t)),
      .DEPTH       (COMPLETION_DEPTH),
      .FALL_THROUGH(1'b1)
  ) u_completion_queue (
      .clk       (clk),
      .rst_n     (rst_n),
      .push      (completion_push),
      .push_data (completion_push_data),
      .pop       ({1'b0, completion_head_valid[0]}),
      .head_valid(completion_head_valid),
      .head_data (completion_head),
      .count     (completion_count)
  );

  assign rdp_axi_rob_valid = completion_head_valid[0];
  assign rdp_axi_rob_row = completion_head[0].index;
  assign rdp_axi_rob_data = completion_head[0].data;
  assign rdp_axi_rob_poison = completion_head[0].poison;

  // RMW fills and training reads
  always_comb begin
    for (int i = 0; i < 2; i++) begin
      is_half[i] = burst_valid[i] && (burst_info[i].tag.dest != TAG_ROB);
      half_entry[i] = '{
          dest: burst_info[i].tag.dest,
          index: burst_info[i].tag.index,
          half: burst_info[i].tag.half,
          data: burst_data[i],
          ecc: burst_ecc[i],
          uncorrectable: burst_uncorrectable[i],
          error: burst_error[i] || burst_info[i].dbi_error || burst_info[i].dpar_error
      };
    end
    half_push[0] = |is_half;
    half_push[1] = &is_half;
    half_push_data[0] = is_half[0] ? half_entry[0] : half_entry[1];
    half_push_data[1] = half_entry[1];
  end

  chw_dp_ram_queue #(
      .WIDTH($bits(half_entry_t)),
      .DEPTH(HALF_QUEUE_DEPTH)
  ) u_half_queue (
      .clk      (clk),
      .rst_n    (rst_n),
      .push     (half_push),
      .push_data(half_push_data),
      .out_valid(half_out_valid),
      .out_data (half_out),
      .count    (half_count)
  );

  assign rdp_fill_valid = half_out_valid && (half_out.dest == TAG_RMW);
  assign rdp_fill_row = half_out.index;
  assign rdp_fill_half = half_out.half;
  assign rdp_fill_data = half_out.data;
  assign rdp_fill_uncorrectable = half_out.uncorrectable;
  assign rdp_train_valid = half_out_valid && (half_out.dest == TAG_TRAIN);
  assign rdp_train_index = half_out.index;
  assign rdp_train_data = half_out.data;
  assign rdp_train_ecc = half_out.ecc;
  assign rdp_train_error = half_out.error;

  // Events, one report per burst. Training reads probe the eye on purpose
  // and are not logged.
  always_comb begin
    for (int i = 0; i < 2; i++) begin
      logic logged;
      logged = burst_valid[i] && (burst_info[i].tag.dest != TAG_TRAIN);
      lane_events[i] = '0;
      lane_events[i].ecc_corrected[0] = logged && burst_corrected[i];
      lane_events[i].ecc_uncorrectable[0] = logged && is_rob[i] && burst_uncorrectable[i];
      lane_events[i].rmw_uncorrectable[0] = logged && (burst_info[i].tag.dest == TAG_RMW)
          && burst_uncorrectable[i];
      lane_events[i].dpar_error[0] = logged && burst_info[i].dpar_error;
      lane_events[i].dbi_error[0] = logged && burst_info[i].dbi_error;
      lane_events[i].sev_reported[0] = logged && burst_info[i].sev_valid;
      lane_events[i].sev_code = lane_events[i].sev_reported[0] ? burst_info[i].sev_code : '0;
      lane_event[i] = lane_events[i].ecc_corrected[0] || lane_events[i].ecc_uncorrectable[0]
          || lane_events[i].rmw_uncorrectable[0] || lane_events[i].dpar_error[0]
          || lane_events[i].dbi_error[0] || lane_events[i].sev_reported[0];
      if (lane_event[i]) lane_events[i].line = burst_info[i].line;
    end

    merged_events = lane_events[0];
    merged_events.ecc_corrected =
        count_both(lane_events[0].ecc_corrected[0], lane_events[1].ecc_corrected[0]);
    merged_events.ecc_uncorrectable =
        count_both(lane_events[0].ecc_uncorrectable[0], lane_events[1].ecc_uncorrectable[0]);
    merged_events.rmw_uncorrectable =
        count_both(lane_events[0].rmw_uncorrectable[0], lane_events[1].rmw_uncorrectable[0]);
    merged_events.dpar_error =
        count_both(lane_events[0].dpar_error[0], lane_events[1].dpar_error[0]);
    merged_events.dbi_error = count_both(lane_events[0].dbi_error[0], lane_events[1].dbi_error[0]);
    merged_events.sev_reported =
        count_both(lane_events[0].sev_reported[0], lane_events[1].sev_reported[0]);
    if (!lane_events[0].sev_reported[0]) merged_events.sev_code = lane_events[1].sev_code;
    if (!lane_event[0]) merged_events.line = lane_events[1].line;
  end

  // Reports leave one per cycle. When the queue cannot take two in a cycle,
  // which only a run of errors on nearly every burst causes, the two go into
  // one entry that counts both bursts of each class and names the line of
  // lane 0.
  always_comb begin
    logic room_for_two;
    room_for_two = (int'(event_count) + int'(event_count != '0)) <= (EVENT_DEPTH - 2);
    event_push = '0;
    event_push_data = lane_events;
    if (&lane_event && room_for_two) begin
      event_push = 2'b11;
    end else if (|lane_event) begin
      event_push = 2'b01;
      event_push_data[0] = merged_events;
    end
  end

  chw_dp_queue #(
      .WIDTH       ($bits(rd_events_t)),
      .DEPTH       (EVENT_DEPTH),
      .FALL_THROUGH(1'b0)
  ) u_event_queue (
      .clk       (clk),
      .rst_n     (rst_n),
      .push      (event_push),
      .push_data (event_push_data),
      .pop       ({1'b0, event_head_valid[0]}),
      .head_valid(event_head_valid),
      .head_data (event_head),
      .count     (event_count)
  );

  assign rdp_csr_events = event_head_valid[0] ? event_head[0] : '0;

  assign route_busy = (|entry_valid_q) || (completion_count != '0) || (half_count != '0)
      || half_out_valid || (event_count != '0);

endmodule
