// -----------------------------------------------------------------------------
// tb_ecc.sv : SECDED codec, every single and double error
// -----------------------------------------------------------------------------
module tb_ecc;
  import dh_data_ecc_pkg::*;

  localparam int unsigned NumWords = 64;
  localparam int unsigned CodeWidth = EccDataWidth + EccCheckWidth;
  localparam int unsigned WatchdogLimit = 2000000;

  ecc_data_t  data;
  ecc_check_t check;
  ecc_data_t  stored_data;
  ecc_check_t stored_check;
  ecc_check_t recomputed;
  ecc_check_t syndrome;
  ecc_data_t  corrected;
  logic       ce;
  logic       ue;

  // Write side, read side
  dh_ecc_enc u_enc (
      .data (data),
      .check(check)
  );

  dh_ecc_enc u_syndrome_enc (
      .data (stored_data),
      .check(recomputed)
  );

  assign syndrome = recomputed ^ stored_check;

  dh_ecc_dec u_dec (
      .data     (stored_data),
      .syndrome (syndrome),
      .corrected(corrected),
      .ce       (ce),
      .ue       (ue)
  );

  int unsigned steps;

  // Store the code word of data with the given bits of the 72 flipped
  task automatic store(logic [CodeWidth-1:0] flip);
    #1;
    {stored_check, stored_data} = {check, data} ^ flip;
    #1;
    steps++;
    if (steps > WatchdogLimit) begin
      $fatal(1, "watchdog: %0d steps", steps);
    end
  endtask

  initial begin
    automatic int unsigned singles = 0;
    automatic int unsigned doubles = 0;
    void'($urandom(32'hecc0_0001));

    for (int word = 0; word < NumWords; word++) begin
      case (word)
        0:       data = '0;
        1:       data = '1;
        default: data = {$urandom(), $urandom()};
      endcase

      // No error
      store('0);
      if (ce || ue || (corrected !== data)) begin
        $fatal(1, "clean word %h: ce %0b ue %0b data %h", data, ce, ue, corrected);
      end

      // Every single error is corrected
      for (int first = 0; first < CodeWidth; first++) begin
        store(CodeWidth'(1) << first);
        if (!ce || ue || (corrected !== data)) begin
          $fatal(1, "word %h bit %0d: ce %0b ue %0b data %h", data, first, ce, ue, corrected);
        end
        singles++;
      end

      // Every double error is detected and leaves the data as stored
      for (int first = 0; first < CodeWidth; first++) begin
        for (int second = first + 1; second < CodeWidth; second++) begin
          store((CodeWidth'(1) << first) | (CodeWidth'(1) << second));
          if (ce || !ue || (corrected !== stored_data)) begin
            $fatal(1, "word %h bits %0d %0d: ce %0b ue %0b data %h", data, first, second, ce, ue,
                   corrected);
          end
          doubles++;
        end
      end
    end

    $display("%0d single and %0d double errors checked", singles, doubles);
    $display("TEST PASSED ecc");
    $finish;
  end

endmodule
