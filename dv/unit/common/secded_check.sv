// SECDED test for one data width

module secded_check #(
    parameter int DATA_W  = 32,
    parameter int WORDS   = 40,
    parameter int DOUBLES = 3000
) (
    input  logic start,
    output logic done,
    output int   errors
);

  localparam int CHECK_W = $clog2(DATA_W + $clog2(DATA_W) + 1) + 1;
  localparam int HAM_W = CHECK_W - 1;
  localparam int CODE_W = DATA_W + CHECK_W;

  logic [ DATA_W-1:0] data;
  logic [CHECK_W-1:0] check;
  logic [ DATA_W-1:0] rx_data;
  logic [CHECK_W-1:0] rx_check;
  logic [ DATA_W-1:0] data_out;
  logic               single;
  logic               double;
  logic [CHECK_W-1:0] syndrome;

  bbl_secded_enc #(
      .DATA_W(DATA_W)
  ) encoder (
      .data (data),
      .check(check)
  );

  bbl_secded_dec #(
      .DATA_W(DATA_W)
  ) decoder (
      .data    (rx_data),
      .check   (rx_check),
      .data_out(data_out),
      .single  (single),
      .double  (double),
      .syndrome(syndrome)
  );

  // Hamming position of every codeword bit: data j, then check bits
  function automatic int code_position(int bit_index);
    int count = 0;
    if (bit_index >= DATA_W) begin
      return (bit_index - DATA_W == HAM_W) ? 0 : (1 << (bit_index - DATA_W));
    end
    for (int position = 1; position < 1024; position++) begin
      if ((position & (position - 1)) != 0) begin
        if (count == bit_index) begin
          return position;
        end
        count++;
      end
    end
    return -1;
  endfunction

  // Reference encoder written from the code's definition
  function automatic logic [CHECK_W-1:0] reference_check(logic [DATA_W-1:0] value);
    logic [CHECK_W-1:0] result = '0;
    for (int check_index = 0; check_index < HAM_W; check_index++) begin
      for (int bit_index = 0; bit_index < DATA_W; bit_index++) begin
        if ((code_position(bit_index) >> check_index) & 1) begin
          result[check_index] ^= value[bit_index];
        end
      end
    end
    result[HAM_W] = ^{value, result[HAM_W-1:0]};
    return result;
  endfunction

  function automatic logic [DATA_W-1:0] random_data();
    logic [DATA_W+31:0] value;
    for (int chunk = 0; chunk < (DATA_W + 31) / 32; chunk++) begin
      value[chunk*32+:32] = $urandom;
    end
    return value[DATA_W-1:0];
  endfunction

  task automatic fail(string what);
    errors++;
    if (errors <= 5) begin
      $display("  secded %0d: %s data %h check %h -> single %b double %b syndrome %h out %h",
               DATA_W, what, rx_data, rx_check, single, double, syndrome, data_out);
    end
  endtask

  // Apply a codeword, flipping the bits set in flips
  task automatic apply(logic [CODE_W-1:0] flips);
    logic [CODE_W-1:0] codeword;
    codeword = {check, data} ^ flips;
    rx_data  = codeword[DATA_W-1:0];
    rx_check = codeword[CODE_W-1:DATA_W];
    #1;
  endtask

  initial begin
    int singles;
    int doubles;
    done = 1'b0;
    errors = 0;
    singles = 0;
    doubles = 0;
    data = '0;
    rx_data = '0;
    rx_check = '0;
    wait (start);

    for (int word = 0; word < WORDS; word++) begin
      // Encode against the reference
      case (word)
        0: data = '0;
        1: data = '1;
        default: data = random_data();
      endcase
      #1;
      if (check !== reference_check(data)) begin
        fail($sformatf("encoder gave %h, reference %h", check, reference_check(data)));
      end

      apply('0);
      if (single || double || data_out !== data || syndrome !== '0) begin
        fail("clean word flagged");
      end

      // Every single flip is corrected and located
      for (int bit_index = 0; bit_index < CODE_W; bit_index++) begin
        logic [CHECK_W-1:0] expected_syndrome;
        expected_syndrome = {1'b1, HAM_W'(code_position(bit_index))};
        apply(CODE_W'(1) << bit_index);
        singles++;
        if (!single || double || data_out !== data || syndrome !== expected_syndrome) begin
          fail($sformatf("single flip of bit %0d", bit_index));
        end
      end
    end

    // Random double flips are detected
    for (int trial = 0; trial < DOUBLES; trial++) begin
      int first;
      int second;
      data  = random_data();
      first = $urandom_range(CODE_W - 1);
      do begin
        second = $urandom_range(CODE_W - 1);
      end while (second == first);
      #1;
      apply((CODE_W'(1) << first) | (CODE_W'(1) << second));
      doubles++;
      if (single || !double) begin
        fail($sformatf("double flip of bits %0d and %0d", first, second));
      end
    end

    $display("  secded %0d: %0d single flips, %0d double flips, %0d errors", DATA_W, singles,
             doubles, errors);
    done = 1'b1;
  end

endmodule
