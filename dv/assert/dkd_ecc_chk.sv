// The decoders have no clock, so the checker samples on the clock of the testbench that
// compiles it. A testbench other than tb_ecc defines DKD_ECC_CHK_CLK to its own clock.
`ifndef DKD_ECC_CHK_CLK
`define DKD_ECC_CHK_CLK tb_ecc.clk
`endif

module dkd_ecc_chk #(
    parameter int DATA_W  = 32,
    parameter int CHECK_W = 7
) (
    input logic               clk,
    input logic [ DATA_W-1:0] data,
    input logic [CHECK_W-1:0] check,
    input logic [CHECK_W-1:0] syndrome,
    input logic               correctable,
    input logic               uncorrectable,
    input logic [ DATA_W-1:0] data_fixed
);

  // H-matrix rule: the weight-3 values in increasing order, then the weight-5 values
  function automatic logic [DATA_W*CHECK_W-1:0] rule_columns();
    logic [DATA_W*CHECK_W-1:0] columns = '0;
    int found = 0;
    for (int weight = 3; weight <= 5; weight += 2) begin
      for (int value = 0; value < (1 << CHECK_W); value++) begin
        if ($countones(value) == weight && found < DATA_W) begin
          columns[found*CHECK_W+:CHECK_W] = CHECK_W'(value);
          found++;
        end
      end
    end
    return columns;
  endfunction

  localparam logic [DATA_W*CHECK_W-1:0] Columns = rule_columns();

  // syndrome from the rule, and the data bit it names if any
  logic [CHECK_W-1:0] rule_syndrome;
  logic [ DATA_W-1:0] rule_flip;
  logic               rule_single;

  always_comb begin
    rule_syndrome = check;
    for (int i = 0; i < DATA_W; i++) begin
      if (data[i]) rule_syndrome ^= Columns[i*CHECK_W+:CHECK_W];
    end
    rule_flip = '0;
    for (int i = 0; i < DATA_W; i++) begin
      rule_flip[i] = (rule_syndrome == Columns[i*CHECK_W+:CHECK_W]);
    end
    rule_single = (rule_flip != '0) || ($countones(rule_syndrome) == 1);
  end

  a_syndrome :
  assert property (@(posedge clk) syndrome == rule_syndrome);

  // a codeword as written
  a_clean :
  assert property (@(posedge clk)
      rule_syndrome == '0 |-> !correctable && !uncorrectable && data_fixed == data);

  // one bit from a codeword, data or check
  a_single :
  assert property (@(posedge clk)
      rule_single |-> correctable && !uncorrectable && data_fixed == (data ^ rule_flip));

  // two bits from a codeword give a nonzero syndrome of even weight
  a_double :
  assert property (@(posedge clk)
      rule_syndrome != '0 && !(^rule_syndrome) |-> uncorrectable && !correctable);

  // any other syndrome that names no column
  a_other :
  assert property (@(posedge clk)
      rule_syndrome != '0 && !rule_single |-> uncorrectable && !correctable);

  a_known :
  assert property (@(posedge clk) !$isunknown(
      {data, check}
  ) |-> !$isunknown(
      {syndrome, correctable, uncorrectable, data_fixed}
  ));

  c_ecc_check_bit_fixed :
  cover property (@(posedge clk) correctable && rule_flip == '0);
  c_ecc_data_bit_fixed :
  cover property (@(posedge clk) correctable && rule_flip != '0);
  c_ecc_double :
  cover property (@(posedge clk) uncorrectable && !(^rule_syndrome));

endmodule

bind dkd_ecc39_dec dkd_ecc_chk #(
    .DATA_W (32),
    .CHECK_W(7)
) u_ecc_chk (
    .clk          (`DKD_ECC_CHK_CLK),
    .data         (data),
    .check        (check),
    .syndrome     (syndrome),
    .correctable  (correctable),
    .uncorrectable(uncorrectable),
    .data_fixed   (data_fixed)
);

bind dkd_ecc74_dec dkd_ecc_chk #(
    .DATA_W (66),
    .CHECK_W(8)
) u_ecc_chk (
    .clk          (`DKD_ECC_CHK_CLK),
    .data         (data),
    .check        (check),
    .syndrome     (syndrome),
    .correctable  (correctable),
    .uncorrectable(uncorrectable),
    .data_fixed   (data_fixed)
);
