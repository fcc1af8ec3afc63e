// ============================================================================
// tb_regs.sv
// Register header against package and interface tables
// ============================================================================

module tb_regs;

  import glj_tb_pkg::*;
  import glj_reg_pkg::*;

  localparam int MIN_CHECKS = 500;
  localparam int FIELD_TRIALS = 8;
  localparam int WATCHDOG_NS = 1_000_000;
  localparam int NUM_BANKS = 1 << (CH_BANK_SEL_BIT - CH_BANK_CH_LSB);

  typedef logic [63:0] value_t;

  // ==========================================================================
  // Header tables
  // ==========================================================================

  import "DPI-C" function string glj_regs_error();
  import "DPI-C" function int glj_regs_constant_count();
  import "DPI-C" function string glj_regs_constant_name(input int index);
  import "DPI-C" function longint glj_regs_constant_value(input int index);
  import "DPI-C" function int glj_regs_field_count();
  import "DPI-C" function string glj_regs_field_name(input int index);
  import "DPI-C" function int glj_regs_field_get(
    input int index,
    input int word
  );
  import "DPI-C" function int glj_regs_field_prep(
    input int index,
    input int value
  );
  import "DPI-C" function int glj_regs_ch_reg(
    input int channel,
    input int offset
  );

  TestResult result;
  value_t header[string];
  bit from_package[string];
  bit from_document[string];

  function automatic bit starts_with(string text, string prefix);
    return text.len() >= prefix.len() && text.substr(0, prefix.len() - 1) == prefix;
  endfunction

  function automatic bit ends_with(string text, string suffix);
    return text.len() >= suffix.len() &&
        text.substr(text.len() - suffix.len(), text.len() - 1) == suffix;
  endfunction

  function automatic string strip_suffix(string text, string suffix);
    return text.substr(0, text.len() - suffix.len() - 1);
  endfunction

  function automatic bit expect_header(string name, value_t expected, string source);
    if (!header.exists(name)) begin
      result.fail($sformatf("%s has no header macro %s", source, name));
      return 1'b0;
    end
    result.check(header[name] == expected, $sformatf(
                 "%s is %0h in the header, %0h in %s", name, header[name], expected, source));
    return 1'b1;
  endfunction

  function automatic void load_header();
    for (int index = 0; index < glj_regs_constant_count(); index++) begin
      header[glj_regs_constant_name(index)] = value_t'(glj_regs_constant_value(index));
    end
  endfunction

  // ==========================================================================
  // Generated checks
  // ==========================================================================

  function automatic void package_entry(string package_name, string header_name, value_t value);
    if (expect_header(header_name, value, {"glj_reg_pkg::", package_name})) begin
      from_package[header_name] = 1'b1;
    end
  endfunction

  function automatic void doc_offset(string register, string header_name, value_t offset);
    if (expect_header(header_name, offset, {"the interface table row ", register})) begin
      from_document[header_name] = 1'b1;
    end
  endfunction

  // Registers without a header reset value must reset to zero.
  function automatic void doc_reset(string register, string header_name, value_t value);
    if (header_name == "") begin
      result.check(value == 0, {register, " has a reset in the interface only"});
    end else if (expect_header(header_name, value, {"the interface reset of ", register})) begin
      from_document[header_name] = 1'b1;
    end
  endfunction

  function automatic void doc_field(string label, string field, int lsb, int width);
    string source;
    source = {"interface field ", label};
    if (header.exists({field, "_BIT"})) begin
      result.check(width == 1, $sformatf("%s is one bit in the header", source));
      void'(expect_header({field, "_BIT"}, value_t'(lsb), source));
      from_document[{field, "_BIT"}] = 1'b1;
    end else begin
      if (expect_header({field, "_LSB"}, value_t'(lsb), source)) begin
        from_document[{field, "_LSB"}] = 1'b1;
      end
      if (expect_header({field, "_WIDTH"}, value_t'(width), source)) begin
        from_document[{field, "_WIDTH"}] = 1'b1;
      end
    end
  endfunction

  function automatic void doc_state(string state, string header_name, value_t code);
    if (expect_header(header_name, code, {"the interface state ", state})) begin
      from_document[header_name] = 1'b1;
    end
  endfunction

  function automatic void doc_bank(value_t base, value_t stride);
    if (expect_header("GLJ_REG_CH_BASE", base, "the interface bank base")) begin
      from_document["GLJ_REG_CH_BASE"] = 1'b1;
    end
    if (expect_header("GLJ_REG_CH_STRIDE", stride, "the interface bank stride")) begin
      from_document["GLJ_REG_CH_STRIDE"] = 1'b1;
    end
  endfunction

  function automatic void generation_error(string message);
    result.fail(message);
  endfunction

  task automatic generated_checks();
    `include "glj_regs_list.svh"
  endtask

  // ==========================================================================
  // Header macros without a package localparam
  // ==========================================================================

  function automatic value_t field_mask(value_t lsb, value_t width);
    return ((value_t'(1) << width) - 1) << lsb;
  endfunction

  // Masks follow from the field, a package width without a position means
  // bit 0 and a package position without a width means one bit.
  function automatic void check_derived(string name);
    string  base;
    value_t lsb;
    value_t width;
    if (ends_with(name, "_MASK")) begin
      base = strip_suffix(name, "_MASK");
      if (header.exists({base, "_LSB"}) && header.exists({base, "_WIDTH"})) begin
        lsb   = header[{base, "_LSB"}];
        width = header[{base, "_WIDTH"}];
        result.check(lsb + width <= value_t'(APB_DATA_W), $sformatf("%s is too wide", base));
        void'(expect_header(name, field_mask(lsb, width), "its _LSB and _WIDTH"));
      end else if (header.exists({base, "_BIT"})) begin
        void'(expect_header(name, field_mask(header[{base, "_BIT"}], 1), "its _BIT"));
      end else begin
        result.fail($sformatf("%s has no _LSB and _WIDTH or _BIT", name));
      end
    end else if (ends_with(name, "_WIDTH")) begin
      base = strip_suffix(name, "_WIDTH");
      result.check(from_package.exists({base, "_LSB"}) && header[name] == 1, $sformatf(
                   "%s is neither in glj_reg_pkg nor a one-bit field at a package position", name));
    end else if (ends_with(name, "_LSB")) begin
      base = strip_suffix(name, "_LSB");
      result.check(from_package.exists({base, "_WIDTH"}) && header[name] == 0, $sformatf(
                   "%s is neither in glj_reg_pkg nor bit 0 of a package width", name));
    end else if (!from_document.exists(name)) begin
      result.fail($sformatf("%s has no counterpart in glj_reg_pkg", name));
    end
  endfunction

  function automatic bit documented_kind(string name);
    return starts_with(name, "GLJ_REG_") || starts_with(name, "GLJ_STATE_") ||
        ends_with(name, "_RESET") || ends_with(name, "_VALUE");
  endfunction

  function automatic void check_header_entries();
    string base;
    foreach (header[name]) begin
      if (documented_kind(name)) begin
        result.check(from_document.exists(name), {name, " is not in the interface tables"});
      end
      if (ends_with(name, "_LSB")) begin
        base = strip_suffix(name, "_LSB");
        result.check(header.exists({base, "_WIDTH"}) && header.exists({base, "_MASK"}), $sformatf(
                     "%s lacks _WIDTH or _MASK", base));
      end else if (ends_with(name, "_WIDTH")) begin
        base = strip_suffix(name, "_WIDTH");
        result.check(header.exists({base, "_LSB"}) && header.exists({base, "_MASK"}), $sformatf(
                     "%s lacks _LSB or _MASK", base));
      end else if (ends_with(name, "_BIT")) begin
        base = strip_suffix(name, "_BIT");
        result.check(header.exists({base, "_MASK"}), $sformatf("%s lacks _MASK", base));
      end
      if (!from_package.exists(name)) begin
        check_derived(name);
      end
    end
  endfunction

  // ==========================================================================
  // Address map and helper macros
  // ==========================================================================

  function automatic bit is_offset(string name);
    return starts_with(name, "GLJ_REG_") && name != "GLJ_REG_CH_BASE" &&
        name != "GLJ_REG_CH_STRIDE";
  endfunction

  // Offsets are aligned and distinct, channel offsets fit the bank, and
  // GLJ_CH_REG matches the bank decode of the package.
  function automatic void check_addresses();
    string  used_global[value_t];
    string  used_bank  [value_t];
    value_t offset;
    value_t expected;
    value_t address;
    foreach (header[name]) begin
      if (!is_offset(name)) begin
        continue;
      end
      offset = header[name];
      result.check(offset[REG_WORD_LSB-1:0] == 0, {name, " is not word aligned"});

      if (starts_with(name, "GLJ_REG_CH_")) begin
        result.check(offset < (1 << CH_BANK_OFFSET_W), {name, " lies outside the channel bank"});
        result.check(!used_bank.exists(offset), {name, " shares its offset"});
        used_bank[offset] = name;
        for (int channel = 0; channel < NUM_BANKS; channel++) begin
          expected = (value_t'(1) << CH_BANK_SEL_BIT) | (value_t'(channel) << CH_BANK_CH_LSB) |
              offset;
          address = value_t'(glj_regs_ch_reg(channel, int'(offset)));
          result.check(address == expected, $sformatf(
                       "GLJ_CH_REG(%0d, %s) is %0h, expected %0h", channel, name, address, expected
                       ));
        end
      end else begin
        result.check(offset < (1 << CH_BANK_SEL_BIT), {name, " lies in the channel banks"});
        result.check(!used_global.exists(offset), {name, " shares its offset"});
        used_global[offset] = name;
      end
    end
    result.check(used_bank.size() > 0 && used_global.size() > 0, "header has no offsets");
  endfunction

  function automatic void check_field_helpers();
    string field;
    value_t lsb;
    value_t width;
    logic [APB_DATA_W-1:0] mask;
    logic [APB_DATA_W-1:0] word;
    logic [APB_DATA_W-1:0] value;
    logic [APB_DATA_W-1:0] placed;
    result.check(glj_regs_field_count() > 0, "header has no fields");
    for (int index = 0; index < glj_regs_field_count(); index++) begin
      field = glj_regs_field_name(index);
      lsb   = header[{field, "_LSB"}];
      width = header[{field, "_WIDTH"}];
      mask  = APB_DATA_W'(field_mask(lsb, width));
      for (int trial = 0; trial < FIELD_TRIALS; trial++) begin
        word   = $urandom();
        value  = glj_regs_field_get(index, word);
        placed = glj_regs_field_prep(index, word);
        result.check(value == (word & mask) >> lsb, $sformatf(
                     "GLJ_FIELD_GET(%s, %0h) is %0h", field, word, value));
        result.check(placed == ((word << lsb) & mask), $sformatf(
                     "GLJ_FIELD_PREP(%s, %0h) is %0h", field, word, placed));
      end
    end
  endfunction

  // ==========================================================================
  // Run
  // ==========================================================================

  initial begin
    string error;
    result = new(test_name("regs"));
    void'(seed_random());

    error = glj_regs_error();
    if (error != "") begin
      result.fail(error);
    end else begin
      load_header();
      generated_checks();
      check_header_entries();
      check_addresses();
      check_field_helpers();
    end
    result.finish(MIN_CHECKS);
  end

  initial begin
    #(WATCHDOG_NS);
    $display("FAIL %s: watchdog after %0d ns", result.name, WATCHDOG_NS);
    $finish;
  end

endmodule
