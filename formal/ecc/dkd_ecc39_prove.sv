module dkd_ecc39_prove (
    input wire [31:0] data,
    input wire [ 5:0] first,
    input wire [ 5:0] second
);

  localparam integer DataW = 32;
  localparam integer CheckW = 7;
  localparam integer WordW = DataW + CheckW;
  localparam [WordW-1:0] WordOne = 1;

  // column i of the H-matrix rule: the weight-3 values in increasing order, then
  // the weight-5 values
  function automatic [CheckW-1:0] rule_column;
    input integer index;
    integer weight;
    integer value;
    integer count;
    integer position;
    integer found;
    begin
      rule_column = {CheckW{1'b0}};
      found = 0;
      for (weight = 3; weight <= 5; weight = weight + 2) begin
        for (value = 0; value < (1 << CheckW); value = value + 1) begin
          count = 0;
          for (position = 0; position < CheckW; position = position + 1) begin
            count = count + ((value >> position) & 1);
          end
          if (count == weight) begin
            if (found == index) rule_column = value[CheckW-1:0];
            found = found + 1;
          end
        end
      end
    end
  endfunction

  wire    [CheckW-1:0] check;
  wire    [ WordW-1:0] word = {check, data};
  wire    [ WordW-1:0] single_word = word ^ (WordOne << first);
  wire    [ WordW-1:0] double_word = single_word ^ (WordOne << second);

  wire    [CheckW-1:0] clean_syndrome;
  wire                 clean_correctable;
  wire                 clean_uncorrectable;
  wire    [ DataW-1:0] clean_data;
  wire    [CheckW-1:0] single_syndrome;
  wire                 single_correctable;
  wire                 single_uncorrectable;
  wire    [ DataW-1:0] single_data;
  wire    [CheckW-1:0] double_syndrome;
  wire                 double_correctable;
  wire                 double_uncorrectable;
  wire    [ DataW-1:0] double_data;

  reg     [CheckW-1:0] rule_check;
  integer              i;

  dkd_ecc39_enc u_enc (
      .data (data),
      .check(check)
  );

  dkd_ecc39_dec u_clean (
      .data         (word[DataW-1:0]),
      .check        (word[WordW-1:DataW]),
      .syndrome     (clean_syndrome),
      .correctable  (clean_correctable),
      .uncorrectable(clean_uncorrectable),
      .data_fixed   (clean_data)
  );

  dkd_ecc39_dec u_single (
      .data         (single_word[DataW-1:0]),
      .check        (single_word[WordW-1:DataW]),
      .syndrome     (single_syndrome),
      .correctable  (single_correctable),
      .uncorrectable(single_uncorrectable),
      .data_fixed   (single_data)
  );

  dkd_ecc39_dec u_double (
      .data         (double_word[DataW-1:0]),
      .check        (double_word[WordW-1:DataW]),
      .syndrome     (double_syndrome),
      .correctable  (double_correctable),
      .uncorrectable(double_uncorrectable),
      .data_fixed   (double_data)
  );

  // check bits from the rule, independent of the generated table
  always @(*) begin
    rule_check = {CheckW{1'b0}};
    for (i = 0; i < DataW; i = i + 1) begin
      if (data[i]) rule_check = rule_check ^ rule_column(i);
    end
  end

  // positions in the codeword, the second distinct from the first
  always @(*) begin
    assume (first < WordW);
    assume (second < WordW);
    assume (first != second);
  end

  // the table is the rule
  always @(*) begin
    assert (check == rule_check);
  end

  // no error, one error, two errors
  always @(*) begin

    assert (clean_syndrome == {CheckW{1'b0}});
    assert (!clean_correctable);
    assert (!clean_uncorrectable);
    assert (clean_data == data);

    assert (single_correctable);
    assert (!single_uncorrectable);
    assert (single_data == data);

    assert (double_uncorrectable);
    assert (!double_correctable);
  end

`ifdef DKD_ECC_REACH
  // a check-bit error corrected, and a double error across data and check bits
  always @(*) begin
    cover (first >= DataW && single_correctable && single_syndrome != {CheckW{1'b0}});
    cover (first < DataW && second >= DataW && double_uncorrectable && data != {DataW{1'b0}});
  end
`endif

endmodule
