// Projected time of the egress as a duration in 2^-16 ns that counts down to a floor.
// Every cycle the value adds its addend, which the user registers a cycle ahead: the negated
// increment, or a wire time in a grow cycle. The value is kept as a low and a high half and the
// carry out of the low half, which the high half takes one cycle later, so no chain in the loop
// is longer than 16 bits. A load replaces the value, and a freeze keeps it. The zero flag reads
// the halves and the carry directly rather than the value, which keeps the carry's add off the
// paths of its users.
module mts_egress_countdown (
    input logic clk,
    input logic rst_n,

    // The floor is whole ns, so its low half is never read
    /* verilator lint_off UNUSEDSIGNAL */
    input logic [31:0] floor_q16,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic [31:0] increment_q16,
    input logic [31:0] addend,

    input logic        grow,
    input logic        load,
    input logic [31:0] load_value,
    input logic        freeze,

    output logic [31:0] value,
    output logic        zero
);

  logic [15:0] value_low;
  logic [15:0] value_high;
  logic value_carry;
  logic [16:0] limit_high[3];
  logic limit_zero;

  // Limits for the high half: floor plus increment, less one (never below zero), and plus one
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int index = 0; index < 3; index++) limit_high[index] <= '1;
      limit_zero <= 1'b0;
    end else begin
      limit_zero <= floor_q16[31:16] == '0 && increment_q16[31:16] == '0;
      limit_high[0] <= floor_q16[31:16] == '0 && increment_q16[31:16] == '0 ? '0 :
          {1'b0, floor_q16[31:16]} + {1'b0, increment_q16[31:16]} + 17'h1_FFFF;
      limit_high[1] <= {1'b0, floor_q16[31:16]} + {1'b0, increment_q16[31:16]};
      limit_high[2] <= {1'b0, floor_q16[31:16]} + {1'b0, increment_q16[31:16]} + 17'd1;
    end
  end

  logic high_wrapped;
  logic low_borrow;
  logic [1:0] limit_index;
  logic [2:0] high_at_limit;
  logic above_floor;
  logic [16:0] low_sum;
  logic [16:0] high_sum;
  logic grown_over;

  assign value = {value_high + 16'(value_carry), value_low};

  // The high half with its carry is zero when it is all ones with a carry pending
  assign high_wrapped = &value_high && value_carry;
  assign zero = value_low == '0 && (high_wrapped || (value_high == '0 && !value_carry));
  assign low_borrow = value_low < increment_q16[15:0];
  assign limit_index = 2'(low_borrow) - 2'(value_carry) + 2'd1;

  // All three limits are compared at once, and the borrow and carry only pick a result
  always_comb begin
    for (int index = 0; index < 3; index++) begin
      high_at_limit[index] = {1'b0, value_high} >= limit_high[index];
    end
  end

  assign above_floor = high_wrapped ? limit_zero && !low_borrow : high_at_limit[limit_index];

  assign low_sum = {1'b0, value_low} + {1'b0, addend[15:0]};
  assign high_sum = {1'b0, value_high} + {1'b0, addend[31:16]} + 17'(value_carry);
  assign grown_over = (!high_wrapped && high_sum[16]) || (&high_sum[15:0] && low_sum[16]);

  // A grow saturates just under 65,536 ns
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      value_low   <= '0;
      value_high  <= '0;
      value_carry <= 1'b0;
    end else if (grow) begin
      if (grown_over) begin
        value_low   <= '1;
        value_high  <= '1;
        value_carry <= 1'b0;
      end else begin
        value_low   <= low_sum[15:0];
        value_high  <= high_sum[15:0];
        value_carry <= low_sum[16];
      end
    end else if (load) begin
      value_low   <= load_value[15:0];
      value_high  <= load_value[31:16];
      value_carry <= 1'b0;
    end else if (freeze) begin
      value_low   <= value_low;
      value_high  <= value_high;
      value_carry <= value_carry;
    end else if (above_floor) begin
      value_low   <= low_sum[15:0];
      value_high  <= high_sum[15:0];
      value_carry <= low_sum[16];
    end else begin
      value_low   <= '0;
      value_high  <= floor_q16[31:16];
      value_carry <= 1'b0;
    end
  end

endmodule
