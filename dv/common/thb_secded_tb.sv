// SECDED encoder and decoder: clean lines, every single flip, random double flips
module thb_secded_tb;

  localparam int DataW = 512;
  localparam int CheckW = 11;
  localparam int CodeW = DataW + CheckW;
  localparam int FullSweepLines = 6;
  localparam int RandomLines = 400;
  localparam int DoublesPerLine = 8;

  logic [ DataW-1:0] data;
  logic [CheckW-1:0] check;
  logic [ DataW-1:0] stored_data;
  logic [CheckW-1:0] stored_check;
  logic [ DataW-1:0] corrected;
  logic              single;
  logic              double;

  int                errors = 0;
  int                singles = 0;
  int                doubles = 0;
  int                cleans = 0;

  thb_secded_enc u_enc (
      .data_i (data),
      .check_o(check)
  );

  thb_secded_dec u_dec (
      .data_i  (stored_data),
      .check_i (stored_check),
      .data_o  (corrected),
      .single_o(single),
      .double_o(double)
  );

  initial begin
    #1_000_000;
    $fatal(1, "watchdog: test did not finish");
  end

  // Reference encoder written from the code description
  function automatic logic [CheckW-1:0] reference_check(logic [DataW-1:0] line);
    logic [CheckW-1:0] result;
    int position;
    int index;
    result = '0;
    position = 0;
    index = 0;
    while (index < DataW) begin
      position++;
      if ((position & (position - 1)) != 0) begin
        for (int j = 0; j < CheckW - 1; j++) begin
          if (position[j]) begin
            result[j] ^= line[index];
          end
        end
        index++;
      end
    end
    result[CheckW-1] = ^{line, result[CheckW-2:0]};
    return result;
  endfunction

  function automatic logic [DataW-1:0] random_line(int kind);
    logic [DataW-1:0] line;
    case (kind)
      0: line = '0;
      1: line = '1;
      default: begin
        for (int word = 0; word < DataW / 32; word++) begin
          line[word*32+:32] = $urandom();
        end
      end
    endcase
    return line;
  endfunction

  // Store the encoded line with the given codeword bits flipped
  task automatic apply(logic [DataW-1:0] line, logic [CodeW-1:0] flips);
    data = line;
    #1;
    if (check !== reference_check(line)) begin
      $error("check %h, reference %h", check, reference_check(line));
      errors++;
    end
    {stored_check, stored_data} = {check, line} ^ flips;
    #1;
  endtask

  task automatic expect_clean(logic [DataW-1:0] line);
    apply(line, '0);
    cleans++;
    if (corrected !== line || single !== 1'b0 || double !== 1'b0) begin
      $error("clean line: single %b double %b, data %s", single, double,
             corrected === line ? "ok" : "changed");
      errors++;
    end
  endtask

  task automatic expect_single(logic [DataW-1:0] line, int position);
    logic [CodeW-1:0] flips;
    flips = '0;
    flips[position] = 1'b1;
    apply(line, flips);
    singles++;
    if (corrected !== line || single !== 1'b1 || double !== 1'b0) begin
      $error("flip at %0d: single %b double %b, data %s", position, single, double,
             corrected === line ? "ok" : "wrong");
      errors++;
    end
  endtask

  task automatic expect_double(logic [DataW-1:0] line, int first, int second);
    logic [CodeW-1:0] flips;
    flips = '0;
    flips[first] = 1'b1;
    flips[second] = 1'b1;
    apply(line, flips);
    doubles++;
    if (single !== 1'b0 || double !== 1'b1) begin
      $error("flips at %0d and %0d: single %b double %b", first, second, single, double);
      errors++;
    end
  endtask

  initial begin
    for (int line_index = 0; line_index < FullSweepLines + RandomLines; line_index++) begin
      logic [DataW-1:0] line;
      line = random_line(line_index);
      expect_clean(line);

      if (line_index < FullSweepLines) begin
        for (int position = 0; position < CodeW; position++) begin
          expect_single(line, position);
        end
      end else begin
        expect_single(line, $urandom_range(CodeW - 1));
        expect_single(line, DataW + $urandom_range(CheckW - 1));
      end

      for (int pair = 0; pair < DoublesPerLine; pair++) begin
        int first;
        int second;
        first  = $urandom_range(CodeW - 1);
        second = $urandom_range(CodeW - 2);
        if (second >= first) begin
          second++;
        end
        expect_double(line, first, second);
      end
    end

    $display("%0d clean, %0d single, %0d double cases", cleans, singles, doubles);
    if (errors != 0) begin
      $fatal(1, "FAIL: %0d errors", errors);
    end
    $display("PASS");
    $finish;
  end

endmodule
