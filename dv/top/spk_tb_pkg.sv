// ============================================================================
// spk_tb_pkg.sv : model bridge, cycle count and shared testbench types
// ============================================================================
package spk_tb_pkg;

  import "DPI-C" function string spk_py(input string command);

  longint unsigned cycle = 0;
  int              sv_passed = 0;
  int              sv_failed = 0;

  // --------------------------------------------------------------------------
  // Model calls
  // --------------------------------------------------------------------------
  function automatic string py(input string command);
    string answer;
    answer = spk_py($sformatf("%0d %s", cycle, command));
    if (answer == "error") begin
      sv_failed++;
      $display("ERROR cycle %0d: model call failed: %s", cycle, command.substr(0, 80));
    end
    return answer;
  endfunction

  function automatic void check(input bit condition, input string what);
    if (condition) begin
      sv_passed++;
    end else begin
      sv_failed++;
      $display("ERROR cycle %0d: %s", cycle, what);
    end
  endfunction

  // --------------------------------------------------------------------------
  // Text helpers
  // --------------------------------------------------------------------------
  function automatic int nibble(input byte c);
    if (c >= "0" && c <= "9") return c - "0";
    if (c >= "a" && c <= "f") return c - "a" + 10;
    if (c >= "A" && c <= "F") return c - "A" + 10;
    return 0;
  endfunction

  // Splits on spaces
  function automatic void words(input string text, ref string out[$]);
    int start;
    out.delete();
    start = -1;
    for (int i = 0; i <= text.len(); i++) begin
      if (i == text.len() || text[i] == " ") begin
        if (start >= 0) out.push_back(text.substr(start, i - 1));
        start = -1;
      end else if (start < 0) begin
        start = i;
      end
    end
  endfunction

  function automatic void hex_to_dws(input string text, ref bit [31:0] dws[$]);
    dws.delete();
    for (int i = 0; i + 8 <= text.len(); i += 8) begin
      bit [31:0] dw;
      dw = '0;
      for (int b = 0; b < 4; b++) begin
        dw[8*b+:8] = 8'(nibble(text[i+2*b]) * 16 + nibble(text[i+2*b+1]));
      end
      dws.push_back(dw);
    end
  endfunction

  function automatic string dws_to_hex(ref bit [31:0] dws[$]);
    string text;
    text = "";
    foreach (dws[i]) begin
      text = {text, $sformatf("%08x", {dws[i][7:0], dws[i][15:8], dws[i][23:16], dws[i][31:24]})};
    end
    return text;
  endfunction

  // --------------------------------------------------------------------------
  // One TLP for the receive link
  // --------------------------------------------------------------------------
  class rx_item;
    int        ident;
    int        ph;
    int        pd;
    int        nph;
    int        npd;
    bit [31:0] dws[$];

    function new(input string line);
      string field[$];
      words(line, field);
      ident = field[0].atoi();
      ph    = field[1].atoi();
      pd    = field[2].atoi();
      nph   = field[3].atoi();
      npd   = field[4].atoi();
      hex_to_dws(field[5], dws);
    endfunction
  endclass

endpackage
