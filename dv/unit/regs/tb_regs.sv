module tb_regs;
  import dkt_pkg::*;

  import "DPI-C" function int dkt_regs_count();
  import "DPI-C" function string dkt_regs_name(int index);
  import "DPI-C" function int dkt_regs_value(int index);
  import "DPI-C" function int dkt_regs_model_check();
  import "DPI-C" function int dkt_regs_model_compared();

  localparam string HEADER = "include/dkt_regs.h";

  int errors = 0;
  int expected[string];

  // lowest set bit of a flit or strap with one field set
  function automatic int lowest_bit(logic [FLIT_W-1:0] value);
    for (int bit_index = 0; bit_index < FLIT_W; bit_index++) begin
      if (value[bit_index]) return bit_index;
    end
    return -1;
  endfunction

  `define EXPECT_LSB(NAME, VALUE, FIELD, ONE) \
    VALUE = '0; \
    VALUE.FIELD = ONE; \
    expected[NAME] = lowest_bit(FLIT_W'(VALUE));

  // a field that the header names by one _BIT macro
  function automatic void expect_one_bit(string name, int width);
    if (width != 1) begin
      $display("ERROR: DKT_%s names one bit and the field has %0d in dkt_pkg", name, width);
      errors++;
    end
  endfunction

  function automatic int perm_bit(perm_t perm);
    return int'(4'(perm));
  endfunction

  // first word of a line after its leading blanks, and the rest of the line
  function automatic string first_word(string line, output string rest);
    int start = 0;
    int stop;
    while (start < line.len() && (line[start] == " " || line[start] == "\t")) start++;
    stop = start;
    while (stop < line.len() && !(line[stop] inside {" ", "\t", "\n", "\r"})) stop++;
    rest = stop < line.len() ? line.substr(stop, line.len() - 1) : "";
    return stop > start ? line.substr(start, stop - 1) : "";
  endfunction

  // The table of regs_dpi.c is written by hand, so the header text is read as well, and every
  // macro that it defines must be in that table.
  task automatic header_macros(int seen[string], output int count);
    int file;
    string line;
    string directive;
    string macro;
    string value;
    string guard;
    count = 0;
    file  = $fopen(HEADER, "r");
    if (file == 0) begin
      $display("ERROR: %s cannot be opened", HEADER);
      errors++;
      return;
    end
    forever begin
      if ($fgets(line, file) == 0) break;
      directive = first_word(line, line);
      if (directive == "#ifndef") begin
        guard = first_word(line, line);
      end else if (directive == "#define") begin
        macro = first_word(line, line);
        value = first_word(line, line);
        if (macro == guard && value == "") continue;
        if (macro.len() < 5 || macro.substr(0, 3) != "DKT_" || value == "") begin
          $display("ERROR: cannot parse the definition of %s in %s", macro, HEADER);
          errors++;
        end else if (!seen.exists(macro.substr(4, macro.len() - 1))) begin
          $display("ERROR: %s of %s is not checked against dkt_pkg", macro, HEADER);
          errors++;
        end
        count++;
      end else if (directive.len() > 0 && directive[0] == "#"
                   && !(directive inside {"#endif", "#include"})) begin
        $display("ERROR: unexpected directive %s in %s", directive, HEADER);
        errors++;
      end
    end
    $fclose(file);
    if (guard == "") begin
      $display("ERROR: %s has no include guard", HEADER);
      errors++;
    end
  endtask

  // every member of an enum, by its name less its first skip characters
  /* verilator lint_off DECLFILENAME */
  class enum_members #(
    type T = req_op_e
  );
    static function void expect_all(ref int values[string], input int skip);
      T member = member.first();
      string name;
      forever begin
        name = member.name();
        values[name.substr(skip, name.len()-1)] = int'(member);
        if (member == member.last()) break;
        member = member.next();
      end
    endfunction
  endclass
  /* verilator lint_on DECLFILENAME */

  // Every member of the port enums is expected, so that a member added to dkt_pkg must also
  // reach the header.
  task automatic enum_values();
    enum_members#(req_op_e)::expect_all(expected, 0);
    enum_members#(access_e)::expect_all(expected, 0);
    enum_members#(resp_status_e)::expect_all(expected, 0);

    // a combined page is at most 1 GiB, so SIZE_512G never reaches the response
    enum_members#(page_size_e)::expect_all(expected, 0);
    expected.delete("SIZE_512G");

    // the header drops the SDN_ prefix of the message names
    enum_members#(sdn_msg_e)::expect_all(expected, 4);
  endtask

  task automatic package_values();
    sdn_flit_t flit;
    perm_t perm;
    strap_t strap;

    enum_values();
    expected["MODE_BARE"] = int'(MODE_BARE);
    expected["MODE_SV39"] = int'(MODE_SV39);
    expected["MODE_SV48"] = int'(MODE_SV48);
    expected["MODE_SV39X4"] = int'(MODE_SV39);
    expected["MODE_SV48X4"] = int'(MODE_SV48);
    expected["EXC_INST_ACCESS"] = int'(EXC_INST_ACCESS);
    expected["EXC_LOAD_ACCESS"] = int'(EXC_LOAD_ACCESS);
    expected["EXC_STORE_ACCESS"] = int'(EXC_STORE_ACCESS);
    expected["EXC_INST_PAGE"] = int'(EXC_INST_PAGE);
    expected["EXC_LOAD_PAGE"] = int'(EXC_LOAD_PAGE);
    expected["EXC_STORE_PAGE"] = int'(EXC_STORE_PAGE);
    expected["EXC_INST_GUEST_PAGE"] = int'(EXC_INST_GUEST_PAGE);
    expected["EXC_LOAD_GUEST_PAGE"] = int'(EXC_LOAD_GUEST_PAGE);
    expected["EXC_STORE_GUEST_PAGE"] = int'(EXC_STORE_GUEST_PAGE);

    // response permission bits
    perm = '0;
    perm.u = 1'b1;
    expected["PERM_U"] = perm_bit(perm);
    perm = '0;
    perm.x = 1'b1;
    expected["PERM_X"] = perm_bit(perm);
    perm = '0;
    perm.w = 1'b1;
    expected["PERM_W"] = perm_bit(perm);
    perm = '0;
    perm.r = 1'b1;
    expected["PERM_R"] = perm_bit(perm);

    // flit field positions
    `EXPECT_LSB("FLIT_MSG_LSB", flit, msg, sdn_msg_e'(1))
    `EXPECT_LSB("FLIT_ORIGIN_LSB", flit, origin, 1)
    `EXPECT_LSB("FLIT_TAG_LSB", flit, tag, 1)
    `EXPECT_LSB("FLIT_OP_LSB", flit, op, req_op_e'(1))
    `EXPECT_LSB("FLIT_VIRT_BIT", flit, virt, 1'b1)
    `EXPECT_LSB("FLIT_RS1_X0_BIT", flit, rs1_x0, 1'b1)
    `EXPECT_LSB("FLIT_RS2_X0_BIT", flit, rs2_x0, 1'b1)
    `EXPECT_LSB("FLIT_VMID_LSB", flit, vmid, 1)
    `EXPECT_LSB("FLIT_RS2_LSB", flit, rs2, 1)
    `EXPECT_LSB("FLIT_PAGE_LSB", flit, page, 1)
    `EXPECT_LSB("FLIT_HOLD_BIT", flit, hold, 1'b1)

    // flit field widths
    expected["FLIT_WIDTH"] = $bits(sdn_flit_t);
    expected["FLIT_MSG_WIDTH"] = $bits(flit.msg);
    expected["FLIT_ORIGIN_WIDTH"] = $bits(flit.origin);
    expected["FLIT_TAG_WIDTH"] = $bits(flit.tag);
    expected["FLIT_OP_WIDTH"] = $bits(flit.op);
    expected["FLIT_VMID_WIDTH"] = $bits(flit.vmid);
    expected["FLIT_RS2_WIDTH"] = $bits(flit.rs2);
    expected["FLIT_PAGE_WIDTH"] = $bits(flit.page);
    expect_one_bit("FLIT_VIRT_BIT", $bits(flit.virt));
    expect_one_bit("FLIT_RS1_X0_BIT", $bits(flit.rs1_x0));
    expect_one_bit("FLIT_RS2_X0_BIT", $bits(flit.rs2_x0));
    expect_one_bit("FLIT_HOLD_BIT", $bits(flit.hold));

    // credit classes and strap fields
    expected["CREDIT_REQUEST_BIT"] = int'(SDN_CLASS_REQUEST);
    expected["CREDIT_RESPONSE_BIT"] = int'(SDN_CLASS_RESPONSE);
    expected["SDN_CREDITS"] = int'(SDN_CREDITS);
    `EXPECT_LSB("STRAP_INSTANCE_LSB", strap, instance_id, 1)
    `EXPECT_LSB("STRAP_ROOT_BIT", strap, root, 1'b1)
    `EXPECT_LSB("STRAP_CHILD_LSB", strap, child_present, 1)
    expected["STRAP_WIDTH"] = $bits(strap_t);
    expected["STRAP_INSTANCE_WIDTH"] = $bits(strap.instance_id);
    expected["STRAP_CHILD_WIDTH"] = $bits(strap.child_present);
    expect_one_bit("STRAP_ROOT_BIT", $bits(strap.root));
  endtask

  initial begin
    string name;
    int value;
    int seen[string];
    int macros;

    package_values();

    // every header value against the package
    for (int index = 0; index < dkt_regs_count(); index++) begin
      name = dkt_regs_name(index);
      value = dkt_regs_value(index);
      seen[name] = 1;
      if (!expected.exists(name)) begin
        $display("ERROR: header value DKT_%s has no package counterpart", name);
        errors++;
      end else if (expected[name] != value) begin
        $display("ERROR: DKT_%s is %0d in the header and %0d in dkt_pkg", name, value,
                 expected[name]);
        errors++;
      end
    end

    // every package value in the header
    foreach (expected[key]) begin
      if (!seen.exists(key)) begin
        $display("ERROR: DKT_%s is missing from the header", key);
        errors++;
      end
    end

    // every macro of the header in the checked table
    header_macros(seen, macros);
    if (macros != dkt_regs_count()) begin
      $display("ERROR: %s defines %0d values and %0d are checked", HEADER, macros,
               dkt_regs_count());
      errors++;
    end

    // the port encodings once more against the reference model, which is written from the
    // interface specification and not from dkt_pkg
    errors += dkt_regs_model_check();

    $display("MEASURE header values checked: %0d", dkt_regs_count());
    $display("MEASURE header values checked against the reference model: %0d",
             dkt_regs_model_compared());
    tb_unit_pkg::finish_test(errors);
  end

endmodule

`undef EXPECT_LSB
