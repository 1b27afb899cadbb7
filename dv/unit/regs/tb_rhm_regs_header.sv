// sw/rhm_regs.h against the package values of this build

module tb_rhm_regs_header;
  import rhm_cfg_pkg::*;

  localparam string HEADER = "sw/rhm_regs.h";

  int errors = 0;

  // Value of a #define of the header, or -1 when it has none
  function automatic longint header_value(input string name);
    int file;
    string line;
    string word;
    string found;
    longint value;
    file = $fopen(HEADER, "r");
    if (file == 0) begin
      $error("cannot open %s from the working directory", HEADER);
      return -1;
    end
    while (!$feof(file)) begin
      if ($fgets(line, file) == 0) break;
      if ($sscanf(line, "%s %s %d", word, found, value) == 3 && word == "#define" &&
          found == name) begin
        $fclose(file);
        return value;
      end
    end
    $fclose(file);
    return -1;
  endfunction

  task automatic check(input string name, input longint expected);
    longint value;
    value = header_value(name);
    if (value != expected) begin
      $error("%s is %0d in %s, the package of this build gives %0d", name, value, HEADER,
             expected);
      errors++;
    end else begin
      $display("%s = %0d", name, value);
    end
  endtask

  initial begin
    string slack_min;
    if (HAS_QUAR && HAS_PRAC) slack_min = "RHM_SLACK_MIN";
    else if (HAS_QUAR) slack_min = "RHM_SLACK_MIN_NOPRAC";
    else if (HAS_PRAC) slack_min = "RHM_SLACK_MIN_NOQUAR";
    else slack_min = "RHM_SLACK_MIN_BASE";
    check(slack_min, SLACK_MIN);
    check("RHM_SLACK_RESET", SLACK_DEFAULT);
    if (errors != 0) $fatal(1, "%0d header values differ from the package", errors);
    $display("PASS tb_rhm_regs_header");
    $finish;
  end

endmodule
