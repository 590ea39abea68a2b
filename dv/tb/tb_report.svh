class tb_report;
  static int unsigned errors;
  static int unsigned max_printed = 100;
  static bit provoked;

  static function void error(string message);
    errors++;
    if (provoked) begin
      $display("[%0t] provoked: %s", $time, message);
    end else if (errors <= max_printed) begin
      $display("[%0t] ERROR %s", $time, message);
    end
    if (errors == max_printed + 1) begin
      $display("[%0t] ERROR further errors not printed", $time);
    end
  endfunction

  static function void figure(string message);
    $display("FIGURE %s", message);
  endfunction
endclass
