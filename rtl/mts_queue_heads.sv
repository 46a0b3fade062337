// Waiting queue heads, each held as a descriptor ring code word with its check bits and
// corrected on every read. A head that enters an empty queue is encoded from the enqueue. A refill
// keeps the ring's raw code word, so an error in the ring word is carried into the head and found
// at the take, together with any upset that the head takes while it waits.
module mts_queue_heads
  import mts_pkg::*;
#(
    parameter  int unsigned NUM_QUEUES = BusNumPorts * NumTc,
    localparam int unsigned QueueIdxW  = $clog2(NUM_QUEUES),
    localparam int unsigned CheckW     = DescriptorW <= 26 ? 6 : 7
) (
    input logic clk,

    // Loads
    input logic        [ NUM_QUEUES-1:0] enq_load,
    input descriptor_t                   enq_desc,
    input logic                          fill_load,
    input logic        [  QueueIdxW-1:0] fill_queue,
    input logic        [DescriptorW-1:0] fill_raw,
    input logic        [     CheckW-1:0] fill_syndrome,

    // Corrected heads and their errors
    output descriptor_t                  head_desc  [NUM_QUEUES],
    output logic        [NUM_QUEUES-1:0] head_single,
    output logic        [NUM_QUEUES-1:0] head_double
);

  localparam int unsigned CodeW = DescriptorW + CheckW;

  logic [CheckW-1:0] enq_check;
  logic [CheckW-1:0] raw_expected;
  logic [CodeW-1:0] head_code[NUM_QUEUES];

  // Code words of the enqueue and of the refill. The raw check bits are found again from the raw
  // data and the syndrome, which the ring returns.
  mts_hsiao_enc #(
      .DATA_W(DescriptorW)
  ) u_enq_check (
      .data (enq_desc),
      .check(enq_check)
  );

  mts_hsiao_enc #(
      .DATA_W(DescriptorW)
  ) u_raw_check (
      .data (fill_raw),
      .check(raw_expected)
  );

  // Plain always, so the testbench bit flip may also write the words
  always @(posedge clk) begin
    for (int queue = 0; queue < int'(NUM_QUEUES); queue++) begin
      if (enq_load[queue]) head_code[queue] <= {enq_check, enq_desc};
      else if (fill_load && fill_queue == QueueIdxW'(queue))
        head_code[queue] <= {raw_expected ^ fill_syndrome, fill_raw};
    end
  end

  // Checks. The decode is written out here, as in the decoder module, because the linter
  // misreports the decoder's table function once the decoder has more than a few instances.
  `include "mts_hsiao_table.svh"

  // Syndromes that name one bit: a data bit by its column, a check bit by its own row
  function automatic logic [2**CheckW-1:0] named_syndromes();
    logic [2**CheckW-1:0] named = '0;
    for (int index = 0; index < int'(DescriptorW); index++) begin
      named[CheckW'(hsiao_column(CheckW, index))] = 1'b1;
    end
    for (int row = 0; row < int'(CheckW); row++) named[1<<row] = 1'b1;
    return named;
  endfunction

  localparam logic [2**CheckW-1:0] Named = named_syndromes();

  // The odd syndromes that name no bit are the unused weight-five columns (3b, 3d and 3e at 23
  // data bits). Among odd syndromes they are exactly those with the top three bits set and a
  // low bit set, which is far less logic than the table.
  function automatic logic spare_test_holds();
    logic [CheckW-1:0] syndrome;
    for (int value = 0; value < 2 ** CheckW; value++) begin
      syndrome = CheckW'(value);
      if (^syndrome && Named[value] == (&syndrome[CheckW-1-:3] && |syndrome[CheckW-4:0])) begin
        return 1'b0;
      end
    end
    return 1'b1;
  endfunction

  if (!spare_test_holds()) begin : gen_spare_check
    $error("mts_queue_heads: the spare syndrome test does not fit this descriptor width");
  end

  for (genvar queue = 0; queue < NUM_QUEUES; queue++) begin : gen_head
    logic [DescriptorW-1:0] data;
    logic [     CheckW-1:0] expected;
    logic [     CheckW-1:0] syndrome;
    logic [DescriptorW-1:0] flip;
    logic                   check_bit_error;
    logic                   odd;

    assign data = head_code[queue][DescriptorW-1:0];

    mts_hsiao_enc #(
        .DATA_W(DescriptorW)
    ) u_check (
        .data (data),
        .check(expected)
    );

    assign syndrome = expected ^ head_code[queue][CodeW-1:DescriptorW];

    for (genvar index = 0; index < DescriptorW; index++) begin : gen_match
      localparam logic [7:0] Column = hsiao_column(CheckW, index);
      assign flip[index] = syndrome == Column[CheckW-1:0];
    end

    assign check_bit_error = $countones(syndrome) == 1;
    assign head_desc[queue] = descriptor_t'(data ^ flip);
    assign head_single[queue] = |flip || check_bit_error;

    // The uncorrectable flag gates the head's valid bit, so it is not built from the flips. Every
    // column has odd weight, so the syndrome has the parity of the whole word, found beside the
    // syndrome. A word is uncorrectable when that parity is even and the syndrome is not zero, or
    // when the syndrome is odd and names no bit.
    assign odd = ^head_code[queue];
    assign head_double[queue] = odd ? &syndrome[CheckW-1-:3] && |syndrome[CheckW-4:0] : |syndrome;
  end

`ifndef SYNTHESIS
  event flip_event;
  int   flip_queue;
  int   flip_index;

  // Testbench upset in one bit of a head word, descriptor bits first and check bits above
  task automatic flip_head_bit(input int queue, input int bit_index);
    flip_queue = queue;
    flip_index = bit_index;
    ->flip_event;
    #0;
  endtask

  always @(flip_event) begin
    if (flip_queue >= 0 && flip_queue < int'(NUM_QUEUES) && flip_index >= 0 &&
        flip_index < int'(CodeW)) begin
      head_code[flip_queue][flip_index] = ~head_code[flip_queue][flip_index];
    end
  end
`endif

endmodule
