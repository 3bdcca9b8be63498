// Error log of one event class: saturating counter and last source
//
// Each of up to eight sources reports one or two events per cycle (a second
// event sets event_double with event_valid). A first stage counts the valid and
// double flags apart and picks the lowest-indexed source with its detail. The
// second stage adds both counts to a saturating counter and records the source
// in the LAST register.
module chw_csr_errlog
  import chw_csr_pkg::*;
#(
    parameter int SOURCES = 8
) (
    input  logic                                    clk,
    input  logic                                    rst_n,
    input  logic [    SOURCES-1:0]                  event_valid,
    input  logic [    SOURCES-1:0]                  event_double,
    input  logic [    SOURCES-1:0][SOURCE_BITS-1:0] event_source,
    input  logic [    SOURCES-1:0][DETAIL_BITS-1:0] event_detail,
    input  logic [COUNT_BYTES-1:0]                  count_clear,
    output logic [ COUNT_BITS-1:0]                  log_count,
    output logic [SOURCE_BITS-1:0]                  log_source,
    output logic [DETAIL_BITS-1:0]                  log_detail,
    output logic                                    log_event
);

  localparam int FLAG_COUNT_BITS = $clog2(SOURCES + 1);
  localparam int INC_BITS = $clog2(2 * SOURCES + 1);
  localparam logic [COUNT_BITS-1:0] COUNT_MAX = '1;
  localparam int CLEAR_CHOICES = 2 ** COUNT_BYTES;

  logic [FLAG_COUNT_BITS-1:0] reduce_count;
  logic [FLAG_COUNT_BITS-1:0] reduce_double;
  logic [SOURCE_BITS-1:0] reduce_source;
  logic [DETAIL_BITS-1:0] reduce_detail;

  logic reduce_valid_q;
  logic [FLAG_COUNT_BITS-1:0] reduce_count_q;
  logic [FLAG_COUNT_BITS-1:0] reduce_double_q;
  logic [INC_BITS-1:0] increment;
  logic [SOURCE_BITS-1:0] reduce_source_q;
  logic [DETAIL_BITS-1:0] reduce_detail_q;

  logic [COUNT_BITS-1:0] count_q;
  logic [CLEAR_CHOICES-1:0][COUNT_BITS-1:0] count_base;
  logic [CLEAR_CHOICES-1:0][COUNT_BITS-1:0] count_sum;
  logic [SOURCE_BITS-1:0] source_q;
  logic [DETAIL_BITS-1:0] detail_q;

  // Reduce sources
  always_comb begin
    reduce_count  = '0;
    reduce_double = '0;
    reduce_source = '0;
    reduce_detail = '0;
    for (int source = SOURCES - 1; source >= 0; source--) begin
      reduce_double = reduce_double + FLAG_COUNT_BITS'(event_double[source]);
      if (event_valid[source]) begin
        reduce_count  = reduce_count + 1'b1;
        reduce_source = event_source[source];
        reduce_detail = event_detail[source];
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      reduce_valid_q  <= 1'b0;
      reduce_count_q  <= '0;
      reduce_double_q <= '0;
    end else begin
      reduce_valid_q  <= |event_valid;
      reduce_count_q  <= reduce_count;
      reduce_double_q <= reduce_double;
    end
  end

  // Source and detail carry no control meaning until the valid is set
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      reduce_source_q <= '0;
      reduce_detail_q <= '0;
    end else if (|event_valid) begin
      reduce_source_q <= reduce_source;
      reduce_detail_q <= reduce_detail;
    end
  end

  // Count and record
  // A clear in the same cycle as an event keeps that event's count. Each byte
  // of the counter is cleared by its own strobe. The clear strobes come late
  // from the APB address decode, so the sum is formed for every combination
  // of cleared bytes and the strobes only select one. The two counts are
  // added here rather than in the first stage, which starts at the read data
  // paths of other units.
  assign increment = INC_BITS'(reduce_count_q) + INC_BITS'(reduce_double_q);

  always_comb begin
    for (int choice = 0; choice < CLEAR_CHOICES; choice++) begin
      for (int lane = 0; lane < COUNT_BYTES; lane++) begin
        count_base[choice][8*lane+:8] = choice[lane] ? 8'd0 : count_q[8*lane+:8];
      end
      count_sum[choice] = (count_base[choice] > (COUNT_MAX - COUNT_BITS'(increment))) ?
          COUNT_MAX : count_base[choice] + COUNT_BITS'(increment);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      count_q <= '0;
    end else if ((count_clear != '0) || reduce_valid_q) begin
      count_q <= count_sum[count_clear];
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      source_q <= '0;
      detail_q <= '0;
    end else if (reduce_valid_q) begin
      source_q <= reduce_source_q;
      detail_q <= reduce_detail_q;
    end
  end

  assign log_count  = count_q;
  assign log_source = source_q;
  assign log_detail = detail_q;
  assign log_event  = reduce_valid_q;

endmodule
