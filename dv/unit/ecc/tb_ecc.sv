module tb_ecc;

  localparam int RandomWords = 4000;
  localparam int RandomPairs = 12;
  localparam int RandomPairWords = 12;

  // the two codes, index 0 for (39,32) and 1 for (74,66)
  localparam int NCode = 2;
  localparam int DataMax = 66;
  localparam int CheckMax = 8;
  localparam int DataWidth[NCode] = '{32, 66};
  localparam int CheckWidth[NCode] = '{7, 8};

  logic clk;
  initial clk = 1'b0;
  always #5 clk = ~clk;

  logic [31:0] enc39_data;
  logic [ 6:0] enc39_check;
  logic [31:0] dec39_data;
  logic [ 6:0] dec39_check;
  logic [ 6:0] dec39_syndrome;
  logic        dec39_correctable;
  logic        dec39_uncorrectable;
  logic [31:0] dec39_data_fixed;

  logic [65:0] enc74_data;
  logic [ 7:0] enc74_check;
  logic [65:0] dec74_data;
  logic [ 7:0] dec74_check;
  logic [ 7:0] dec74_syndrome;
  logic        dec74_correctable;
  logic        dec74_uncorrectable;
  logic [65:0] dec74_data_fixed;

  dkd_ecc39_enc u_enc39 (
      .data (enc39_data),
      .check(enc39_check)
  );

  dkd_ecc39_dec u_dec39 (
      .data         (dec39_data),
      .check        (dec39_check),
      .syndrome     (dec39_syndrome),
      .correctable  (dec39_correctable),
      .uncorrectable(dec39_uncorrectable),
      .data_fixed   (dec39_data_fixed)
  );

  dkd_ecc74_enc u_enc74 (
      .data (enc74_data),
      .check(enc74_check)
  );

  dkd_ecc74_dec u_dec74 (
      .data         (dec74_data),
      .check        (dec74_check),
      .syndrome     (dec74_syndrome),
      .correctable  (dec74_correctable),
      .uncorrectable(dec74_uncorrectable),
      .data_fixed   (dec74_data_fixed)
  );

  // reference H-matrix from the rule in the Interface document
  logic [CheckMax-1:0] columns[NCode][DataMax];

  function automatic void build_columns(input int code);
    int found = 0;
    for (int weight = 3; weight <= 5; weight += 2) begin
      for (int value = 0; value < (1 << CheckWidth[code]); value++) begin
        if ($countones(value) == weight && found < DataWidth[code]) begin
          columns[code][found] = CheckMax'(value);
          found++;
        end
      end
    end
    if (found != DataWidth[code]) $fatal(1, "ecc: code %0d has only %0d columns", code, found);
  endfunction

  // column of codeword bit position, data bits first, then check bits
  function automatic logic [CheckMax-1:0] column_of(input int code, input int position);
    if (position < DataWidth[code]) return columns[code][position];
    return CheckMax'(1) << (position - DataWidth[code]);
  endfunction

  function automatic logic [CheckMax-1:0] reference_check(input int code,
                                                          input logic [DataMax-1:0] data);
    logic [CheckMax-1:0] check = '0;
    for (int i = 0; i < DataWidth[code]; i++) begin
      if (data[i]) check ^= columns[code][i];
    end
    return check;
  endfunction

  function automatic logic [DataMax-1:0] random_data(input int code);
    logic [DataMax-1:0] data = {2'($urandom()), $urandom(), $urandom()};
    return (code == 0) ? DataMax'(data[31:0]) : data;
  endfunction

  int errors = 0;
  int clean_checks = 0;
  int single_checks[NCode];
  int double_checks[NCode];

  // flips the bits at first and second (-1 for none) of the codeword of data
  task automatic apply(input int code, input logic [DataMax-1:0] data, input int first,
                       input int second);
    logic [CheckMax-1:0] check = reference_check(code, data);
    logic [DataMax-1:0] data_flip = '0;
    logic [CheckMax-1:0] check_flip = '0;
    logic [CheckMax-1:0] expected_syndrome = '0;
    logic [CheckMax-1:0] got_check;
    logic [CheckMax-1:0] got_syndrome;
    logic got_correctable;
    logic got_uncorrectable;
    logic [DataMax-1:0] got_data;
    int flips = 0;
    bit fail = 1'b0;

    foreach (columns[0][i]) begin
      if (i == first || i == second) begin
        if (i < DataWidth[code]) data_flip[i] = 1'b1;
      end
    end
    for (int position = 0; position < DataWidth[code] + CheckWidth[code]; position++) begin
      if (position == first || position == second) begin
        if (position >= DataWidth[code]) check_flip[position-DataWidth[code]] = 1'b1;
        expected_syndrome ^= column_of(code, position);
        flips++;
      end
    end

    @(negedge clk);
    if (code == 0) begin
      enc39_data  = data[31:0];
      dec39_data  = data[31:0] ^ data_flip[31:0];
      dec39_check = check[6:0] ^ check_flip[6:0];
    end else begin
      enc74_data  = data;
      dec74_data  = data ^ data_flip;
      dec74_check = check ^ check_flip;
    end
    #1;
    if (code == 0) begin
      got_check = CheckMax'(enc39_check);
      got_syndrome = CheckMax'(dec39_syndrome);
      got_correctable = dec39_correctable;
      got_uncorrectable = dec39_uncorrectable;
      got_data = DataMax'(dec39_data_fixed);
    end else begin
      got_check = enc74_check;
      got_syndrome = dec74_syndrome;
      got_correctable = dec74_correctable;
      got_uncorrectable = dec74_uncorrectable;
      got_data = dec74_data_fixed;
    end

    fail = (got_check !== check) || (got_syndrome !== expected_syndrome);
    case (flips)
      0: begin
        fail |= got_correctable !== 1'b0 || got_uncorrectable !== 1'b0 || got_data !== data;
        clean_checks++;
      end
      1: begin
        fail |= got_correctable !== 1'b1 || got_uncorrectable !== 1'b0 || got_data !== data;
        single_checks[code]++;
      end
      default: begin
        fail |= got_correctable !== 1'b0 || got_uncorrectable !== 1'b1;
        double_checks[code]++;
      end
    endcase
    if (fail) begin
      errors++;
      if (errors <= 20) begin
        $display("ecc: code %0d data %h flips %0d/%0d: check %h (expected %h) syndrome %h (%h)",
                 code, data, first, second, got_check, check, got_syndrome, expected_syndrome);
        $display("ecc:   correctable %b uncorrectable %b data_fixed %h", got_correctable,
                 got_uncorrectable, got_data);
      end
    end
  endtask

  task automatic every_single(input int code, input logic [DataMax-1:0] data);
    apply(code, data, -1, -1);
    for (int first = 0; first < DataWidth[code] + CheckWidth[code]; first++) begin
      apply(code, data, first, -1);
    end
  endtask

  task automatic every_pair(input int code, input logic [DataMax-1:0] data);
    for (int first = 0; first < DataWidth[code] + CheckWidth[code]; first++) begin
      for (int second = first + 1; second < DataWidth[code] + CheckWidth[code]; second++) begin
        apply(code, data, first, second);
      end
    end
  endtask

  task automatic random_pairs(input int code, input logic [DataMax-1:0] data);
    int size = DataWidth[code] + CheckWidth[code];
    for (int k = 0; k < RandomPairs; k++) begin
      int first = $urandom_range(size - 1);
      int second = (first + 1 + $urandom_range(size - 2)) % size;
      apply(code, data, first, second);
    end
  endtask

  initial begin
    logic [DataMax-1:0] patterns[$];
    int pair_words[NCode];

    for (int code = 0; code < NCode; code++) begin
      build_columns(code);
      single_checks[code] = 0;
      double_checks[code] = 0;
      pair_words[code] = 0;
    end

    for (int code = 0; code < NCode; code++) begin
      automatic logic [DataMax-1:0] ones = (code == 0) ? DataMax'(32'hFFFF_FFFF) : '1;

      // directed words, every pair of flips on each
      patterns = {'0, ones, ones & {(DataMax / 2) {2'b01}}, ones & {(DataMax / 2) {2'b10}}};
      patterns.push_back(DataMax'(1));
      patterns.push_back(DataMax'(1) << (DataWidth[code] - 1));
      patterns.push_back(ones & DataMax'({(DataMax / 4) + 1{4'b0011}}));
      if (code == 1) begin
        // two nops with their valid bits clear, and two operations with them set
        patterns.push_back({1'b0, 32'h0000_0013, 1'b0, 32'h0000_0013});
        patterns.push_back({1'b1, 32'h0010_0093, 1'b1, 32'hFFF0_0113});
      end
      for (int k = 0; k < RandomPairWords; k++) patterns.push_back(random_data(code));
      foreach (patterns[k]) begin
        every_single(code, patterns[k]);
        every_pair(code, patterns[k]);
        pair_words[code]++;
      end

      // walking one and walking zero
      for (int i = 0; i < DataWidth[code]; i++) begin
        every_single(code, DataMax'(1) << i);
        every_single(code, ones ^ (DataMax'(1) << i));
      end

      // random words
      for (int k = 0; k < RandomWords; k++) begin
        automatic logic [DataMax-1:0] data = random_data(code);
        every_single(code, data);
        random_pairs(code, data);
      end
    end

    @(negedge clk);
    for (int code = 0; code < NCode; code++) begin
      $display("ecc: code (%0d,%0d): %0d single and %0d double errors, every pair on %0d words",
               DataWidth[code] + CheckWidth[code], DataWidth[code], single_checks[code],
               double_checks[code], pair_words[code]);
    end
    $display("ecc: %0d words without error", clean_checks);
    if (errors != 0) $fatal(1, "ecc: %0d mismatches", errors);
    $display("TEST PASSED");
    $finish;
  end

endmodule
