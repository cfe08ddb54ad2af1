// Unit test of hrx_csr against a cycle model of the register map
module hrx_csr_tb
  import hrx_pkg::*;
  import hrx_mon_pkg::*;
#(
    parameter int SYMBOLS = 144,
    parameter int ADC_SLICES = SYMBOLS == 144 ? 48 : 16,
    parameter int MLSE_BLOCK = SYMBOLS == 144 ? 24 : 8,
    parameter int ACS_PER_STAGE = 1
);

  localparam int LAT_MAX = 64;
  localparam int MAX_CYCLES = 2_000_000;
  localparam int HIST_SWEEP = 256;

  // LOCK_CTRL.window grows with floor(log2(144 / SYMBOLS))
  localparam int LOCK_WINDOW = 6 + $clog2(144 / SYMBOLS + 1) - 1;
  localparam bit [31:0] LOCK_CTRL_RESET = 32'h0512_0320 | 32'(LOCK_WINDOW);
  localparam int MIN_TRANS = 8 >> (LOCK_WINDOW - 6);
  localparam bit [31:0] CDR_CTRL_RESET = 32'h0000_0802 | (32'(MIN_TRANS) << 16);

  typedef enum int {
    K_RO,
    K_WO,
    K_RW,
    K_W1C,
    K_RWS,
    K_LANE_RO,
    K_LANE_WO,
    K_LANE_RW
  } kind_e;

  typedef struct {
    string name;
    int offset;
    kind_e kind;
    bit [31:0] reset;
    bit [31:0] mask;
    int sign_bit;
  } reg_t;

  typedef struct {
    string reg_name;
    string name;
    int hi;
    int lo;
  } field_t;

  // Clock, resets and ports
  logic clk = 1'b0;
  logic rst_pin_n = 1'b1;
  logic presetn_pin = 1'b1;
  logic both_arst_n;
  logic lane_rst_n;
  logic lane_rst_req;
  logic apb_rst_n;
  logic apb_rst_req;

  logic [HRX_APB_AW-1:0] paddr = '0;
  logic psel = 1'b0;
  logic penable = 1'b0;
  logic pwrite = 1'b0;
  logic [HRX_APB_DW-1:0] pwdata = '0;
  logic [3:0] pstrb = '0;
  logic [2:0] pprot = '0;
  logic [HRX_APB_DW-1:0] prdata;
  logic pready;
  logic pslverr;
  logic irq;

  hrx_cfg_t csr_lane_cfg;
  logic csr_lane_epoch;
  logic csr_out_ts_arm;
  logic out_csr_epoch;
  hrx_seq_status_t seq_csr_status = '0;
  hrx_cdr_status_t lf_csr_status = '0;
  hrx_ts_status_t out_csr_ts = '0;
  hrx_tap_t [HRX_FFE_TAPS-1:0] ffe_csr_taps = '0;
  hrx_lvl_tbl_t lvl_csr_tbl = '0;
  hrx_trim_t [ADC_SLICES-1:0] tiadc_csr_trim = '0;
  hrx_mon_req_t csr_mon_req;
  hrx_mon_rsp_t mon_csr_rsp = '0;
  hrx_mon_status_t mon_csr_status = '0;

  always #5 clk = ~clk;

  assign both_arst_n = rst_pin_n | presetn_pin;

  hrx_reset_sync u_lane_reset_sync (
      .clk(clk),
      .arst_n(both_arst_n),
      .req_rst_n(rst_pin_n),
      .rst_req(lane_rst_req),
      .rst_n_out(lane_rst_n)
  );

  hrx_reset_sync u_apb_reset_sync (
      .clk(clk),
      .arst_n(both_arst_n),
      .req_rst_n(presetn_pin),
      .rst_req(apb_rst_req),
      .rst_n_out(apb_rst_n)
  );

  hrx_csr #(
      .SYMBOLS(SYMBOLS),
      .ADC_SLICES(ADC_SLICES),
      .MLSE_BLOCK(MLSE_BLOCK),
      .ACS_PER_STAGE(ACS_PER_STAGE)
  ) dut (
      .clk(clk),
      .apb_rst_n(apb_rst_n),
      .apb_rst_req(apb_rst_req),
      .lane_rst_n(lane_rst_n),
      .lane_rst_req(lane_rst_req),
      .paddr(paddr),
      .psel(psel),
      .penable(penable),
      .pwrite(pwrite),
      .pwdata(pwdata),
      .pstrb(pstrb),
      .pprot(pprot),
      .prdata(prdata),
      .pready(pready),
      .pslverr(pslverr),
      .irq(irq),
      .csr_lane_cfg(csr_lane_cfg),
      .csr_lane_epoch(csr_lane_epoch),
      .csr_out_ts_arm(csr_out_ts_arm),
      .out_csr_epoch(out_csr_epoch),
      .seq_csr_status(seq_csr_status),
      .lf_csr_status(lf_csr_status),
      .out_csr_ts(out_csr_ts),
      .ffe_csr_taps(ffe_csr_taps),
      .lvl_csr_tbl(lvl_csr_tbl),
      .tiadc_csr_trim(tiadc_csr_trim),
      .csr_mon_req(csr_mon_req),
      .mon_csr_rsp(mon_csr_rsp),
      .mon_csr_status(mon_csr_status)
  );

  // Lane delay: the epoch reaches the PCS port lane_latency cycles after it
  // leaves the register file
  int lane_latency = HRX_LANE_LAT;
  logic [LAT_MAX-1:0] lane_epoch_line;

  always_ff @(posedge clk or negedge lane_rst_n) begin
    if (!lane_rst_n) begin
      lane_epoch_line <= '0;
    end else begin
      lane_epoch_line <= {lane_epoch_line[LAT_MAX-2:0], csr_lane_epoch};
    end
  end

  assign out_csr_epoch = lane_epoch_line[lane_latency-1];

  // Results
  int passed = 0;
  int failed = 0;
  longint cycle_count = 0;

  task automatic check(input bit ok, input string what);
    if (ok) begin
      passed++;
    end else begin
      failed++;
      if (failed <= 30) $display("FAIL cycle %0d: %s", cycle_count, what);
    end
  endtask

  // Register table, written from the register map of the specification
  reg_t regs[string];
  int reg_at[int];
  string reg_names[$];
  field_t fields[$];
  bit [31:0] header[string];
  int array_base[string];

  function automatic void add_reg(input string name, input int offset, input kind_e kind,
                                  input bit [31:0] reset, input int sign_bit = -1);
    reg_t r;
    r.name = name;
    r.offset = offset;
    r.kind = kind;
    r.reset = reset;
    r.mask = '0;
    r.sign_bit = sign_bit;
    regs[name] = r;
    reg_names.push_back(name);
  endfunction

  function automatic void add_field(input string reg_name, input string name, input int hi,
                                    input int lo);
    field_t f;
    f.reg_name = reg_name;
    f.name = name;
    f.hi = hi;
    f.lo = lo;
    fields.push_back(f);
    for (int b = lo; b <= hi; b++) regs[reg_name].mask[b] = 1'b1;
  endfunction

  function automatic bit [31:0] tgt_image(input int level);
    case (level)
      0: return 32'h0000_0280;
      1: return 32'h0000_0380;
      2: return 32'h0000_0080;
      default: return 32'h0000_0180;
    endcase
  endfunction

  function automatic void build_table();
    string name;
    string irq_names[7] = '{"LOCK", "LOL", "LOS", "TIMEOUT", "COMMIT_DONE", "TS_DONE", "EYE_DONE"};

    add_reg("ID", 'h000, K_RO, 32'h4852_5801);
    add_reg("BUILD", 'h004, K_RO, {
            4'd0, 4'(ACS_PER_STAGE), 8'(MLSE_BLOCK), 8'(ADC_SLICES), 8'(SYMBOLS)});
    add_field("BUILD", "SYMBOLS", 7, 0);
    add_field("BUILD", "ADC_SLICES", 15, 8);
    add_field("BUILD", "MLSE_BLOCK", 23, 16);
    add_field("BUILD", "ACS_PER_STAGE", 27, 24);
    add_reg("COMMIT", 'h008, K_WO, 0);
    add_field("COMMIT", "REQUEST", 0, 0);
    add_reg("STATUS", 'h00C, K_RO, 0);
    add_field("STATUS", "LOCK", 0, 0);
    add_field("STATUS", "SIGDET", 1, 1);
    add_field("STATUS", "COMMIT_BUSY", 2, 2);
    add_field("STATUS", "COMMIT_PENDING", 3, 3);
    add_field("STATUS", "TIMEOUT", 4, 4);
    add_field("STATUS", "LANE_RESET", 5, 5);
    add_field("STATUS", "EYE_ACTIVE", 6, 6);
    add_field("STATUS", "TS_VALID", 7, 7);
    add_field("STATUS", "SEQ_STATE", 11, 8);
    add_field("STATUS", "EPOCH", 12, 12);
    add_reg("IRQ_STATUS", 'h010, K_W1C, 0);
    add_reg("IRQ_ENABLE", 'h014, K_RW, 0);
    add_reg("IRQ_SET", 'h018, K_WO, 0);
    foreach (irq_names[b]) begin
      add_field("IRQ_STATUS", irq_names[b], b, b);
      add_field("IRQ_ENABLE", irq_names[b], b, b);
      add_field("IRQ_SET", irq_names[b], b, b);
    end

    add_reg("MODE", 'h040, K_RWS, 0);
    add_field("MODE", "MODE", 1, 0);
    add_reg("DETECT", 'h044, K_RWS, 1);
    add_field("DETECT", "DETECT", 1, 0);
    add_reg("LANE_CTRL", 'h048, K_RWS, 'h0802);
    add_field("LANE_CTRL", "PRECODE", 0, 0);
    add_field("LANE_CTRL", "GRAY", 1, 1);
    add_field("LANE_CTRL", "LOWCONF_MARGIN", 15, 8);
    add_reg("FFE_MAIN", 'h04C, K_RWS, 'h0080_0004, 24);
    add_field("FFE_MAIN", "POSITION", 4, 0);
    add_field("FFE_MAIN", "TAP", 24, 16);
    add_reg("FFE_PRE1", 'h050, K_RWS, 0, 8);
    add_field("FFE_PRE1", "TAP", 8, 0);
    add_reg("CDR_KP", 'h054, K_RWS, 8);
    add_field("CDR_KP", "SHIFT", 4, 0);
    add_reg("CDR_KI", 'h058, K_RWS, 16);
    add_field("CDR_KI", "SHIFT", 4, 0);
    add_reg("CDR_CTRL", 'h05C, K_RWS, CDR_CTRL_RESET);
    add_field("CDR_CTRL", "ACQ_GEAR", 3, 0);
    add_field("CDR_CTRL", "SLEW", 11, 8);
    add_field("CDR_CTRL", "MIN_TRANS", 23, 16);
    add_reg("CDR_PDMASK", 'h060, K_RWS, 'h7BDE);
    add_field("CDR_PDMASK", "PATTERN", 15, 0);
    add_reg("ADAPT_CTRL", 'h064, K_RWS, 'h303B);
    add_field("ADAPT_CTRL", "TIADC_OFFSET_EN", 0, 0);
    add_field("ADAPT_CTRL", "TIADC_GAIN_EN", 1, 1);
    add_field("ADAPT_CTRL", "TIADC_SKEW_EN", 2, 2);
    add_field("ADAPT_CTRL", "LVL_EN", 3, 3);
    add_field("ADAPT_CTRL", "FFE_EN", 4, 4);
    add_field("ADAPT_CTRL", "TGT_EN", 5, 5);
    add_field("ADAPT_CTRL", "FFE_SIGN_SIGN", 8, 8);
    add_field("ADAPT_CTRL", "DECIM", 15, 12);
    add_reg("ADAPT_MU", 'h068, K_RWS, 'h0C9A8A);
    add_field("ADAPT_MU", "MU_TIADC", 3, 0);
    add_field("ADAPT_MU", "MU_LVL", 7, 4);
    add_field("ADAPT_MU", "MU_FFE", 11, 8);
    add_field("ADAPT_MU", "MU_TGT", 15, 12);
    add_field("ADAPT_MU", "MU_SKEW", 19, 16);
    add_field("ADAPT_MU", "LEAK", 23, 20);
    add_reg("SEQ_SD", 'h06C, K_RWS, 16);
    add_field("SEQ_SD", "DEBOUNCE", 15, 0);
    add_reg("SEQ_FREQ", 'h070, K_RWS, 1024);
    add_field("SEQ_FREQ", "TIME", 19, 0);
    add_reg("SEQ_PHASE", 'h074, K_RWS, 512);
    add_field("SEQ_PHASE", "TIME", 19, 0);
    add_reg("SEQ_ADAPT", 'h078, K_RWS, 256);
    add_field("SEQ_ADAPT", "TIME", 19, 0);
    add_reg("SEQ_WATCHDOG", 'h07C, K_RWS, 16384);
    add_field("SEQ_WATCHDOG", "TIME", 23, 0);
    add_reg("LOCK_CTRL", 'h080, K_RWS, LOCK_CTRL_RESET);
    add_field("LOCK_CTRL", "WINDOW", 3, 0);
    add_field("LOCK_CTRL", "GOOD", 7, 4);
    add_field("LOCK_CTRL", "FAIL", 11, 8);
    add_field("LOCK_CTRL", "ERR_MAG", 23, 16);
    add_field("LOCK_CTRL", "MARGIN", 27, 24);
    add_reg("LOCK_LIMIT", 'h084, K_RWS, 960);
    add_field("LOCK_LIMIT", "ERRORS", 15, 0);
    add_reg("TS_CTRL", 'h088, K_RWS, 2);
    add_field("TS_CTRL", "PI_DELAY", 2, 0);
    add_reg("EYE_PI_OFFSET", 'h08C, K_RWS, 0, 6);
    add_field("EYE_PI_OFFSET", "VALUE", 6, 0);
    add_reg("EYE_LVL_OFFSET", 'h090, K_RWS, 0, 7);
    add_field("EYE_LVL_OFFSET", "VALUE", 7, 0);
    add_reg("EYE_CTRL", 'h094, K_RWS, 'h0400_1000);
    add_field("EYE_CTRL", "ENABLE", 0, 0);
    add_field("EYE_CTRL", "BURST", 15, 8);
    add_field("EYE_CTRL", "DWELL", 31, 16);
    add_reg("MON_CTRL", 'h098, K_RWS, 'h80);
    add_field("MON_CTRL", "PRBS", 1, 0);
    add_field("MON_CTRL", "RAW", 2, 2);
    add_field("MON_CTRL", "SNR_WINDOW", 7, 4);

    array_base["FFE_TAP"] = 'h100;
    array_base["LVL_TARGET"] = 'h180;
    array_base["FFE_TAP_LIVE"] = 'h300;
    array_base["LVL_TARGET_LIVE"] = 'h380;
    array_base["LVL_THR_LIVE"] = 'h3C0;
    array_base["TRIM_LIVE"] = 'h400;
    for (int j = 0; j < 24; j++) begin
      name = $sformatf("FFE_TAP%0d", j);
      add_reg(name, 'h100 + 4 * j, K_RWS, 0, 8);
      add_field(name, "VALUE", 8, 0);
    end
    for (int i = 0; i < 16; i++) begin
      name = $sformatf("LVL_TARGET%0d", i);
      add_reg(name, 'h180 + 4 * i, K_RWS, tgt_image(i / 4), 9);
      add_field(name, "VALUE", 9, 0);
    end

    add_reg("TS_CAPTURE", 'h200, K_LANE_WO, 0);
    add_field("TS_CAPTURE", "ARM", 0, 0);
    add_reg("UI_COUNT_LO", 'h204, K_LANE_RO, 0);
    add_reg("UI_COUNT_HI", 'h208, K_LANE_RO, 0);
    add_reg("PI_PHASE", 'h20C, K_LANE_RO, 0);
    add_field("PI_PHASE", "CODE", 6, 0);
    add_reg("LATENCY_UI", 'h210, K_LANE_RO, 0);
    add_field("LATENCY_UI", "VALUE", 15, 0);
    add_reg("CDR_FREQ", 'h220, K_LANE_RO, 0);
    add_reg("CDR_PPM", 'h224, K_LANE_RO, 0);
    add_reg("PI_CODE", 'h228, K_LANE_RO, 0);
    add_field("PI_CODE", "CODE", 6, 0);
    add_field("PI_CODE", "SPARSE", 8, 8);
    for (int j = 0; j < 24; j++)
    add_reg($sformatf("FFE_TAP_LIVE%0d", j), 'h300 + 4 * j, K_LANE_RO, 0);
    for (int i = 0; i < 16; i++)
    add_reg($sformatf("LVL_TARGET_LIVE%0d", i), 'h380 + 4 * i, K_LANE_RO, 0);
    for (int i = 0; i < 12; i++)
    add_reg($sformatf("LVL_THR_LIVE%0d", i), 'h3C0 + 4 * i, K_LANE_RO, 0);
    for (int s = 0; s < ADC_SLICES; s++) begin
      name = $sformatf("TRIM_LIVE%0d", s);
      add_reg(name, 'h400 + 4 * s, K_LANE_RO, 0);
      add_field(name, "OFFSET", 5, 0);
      add_field(name, "GAIN", 13, 8);
      add_field(name, "SKEW", 21, 16);
    end

    add_reg("CNT_CTRL", 'h500, K_LANE_WO, 0);
    add_field("CNT_CTRL", "SNAPSHOT", 0, 0);
    add_field("CNT_CTRL", "CLEAR", 1, 1);
    add_reg("PRBS_ERR_LO", 'h504, K_LANE_RO, 0);
    add_reg("PRBS_ERR_HI", 'h508, K_LANE_RO, 0);
    add_reg("PRBS_BITS_LO", 'h50C, K_LANE_RO, 0);
    add_reg("PRBS_BITS_HI", 'h510, K_LANE_RO, 0);
    add_reg("LOWCONF_COUNT", 'h514, K_LANE_RO, 0);
    add_reg("SYMERR_COUNT", 'h518, K_LANE_RO, 0);
    add_reg("PRBS_STATUS", 'h51C, K_LANE_RO, 0);
    add_field("PRBS_STATUS", "LOCKED", 0, 0);
    add_reg("SNR", 'h520, K_LANE_RO, 0);
    add_field("SNR", "VALUE", 15, 0);
    add_reg("EYE_ERR", 'h524, K_LANE_RO, 0);
    add_reg("EYE_COUNT", 'h528, K_LANE_RO, 0);
    add_reg("HIST_CTRL", 'h600, K_LANE_RW, 0);
    add_field("HIST_CTRL", "CLEAR", 0, 0);
    add_field("HIST_CTRL", "CLEARING", 0, 0);
    add_reg("HIST_ADDR", 'h604, K_LANE_RW, 0);
    add_field("HIST_ADDR", "BIN", 7, 0);
    add_field("HIST_ADDR", "LEVEL", 9, 8);
    add_reg("HIST_DATA", 'h608, K_LANE_RO, 0);
  endfunction

  // Register header
  function automatic bit [31:0] parse_number(input string text);
    string digits;
    digits = text;
    while (digits.len() > 0 && (digits[digits.len()-1] == "u" || digits[digits.len()-1] == "U")) begin
      digits = digits.substr(0, digits.len() - 2);
    end
    if (digits.len() > 2 && digits[0] == "0" && (digits[1] == "x" || digits[1] == "X")) begin
      return digits.substr(2, digits.len() - 1).atohex();
    end
    return digits.atoi();
  endfunction

  function automatic bit load_header(input string path);
    int fd;
    string line;
    string word;
    string name;
    string value;
    fd = $fopen(path, "r");
    if (fd == 0) return 0;
    while (!$feof(
        fd
    )) begin
      line = "";
      void'($fgets(line, fd));
      if ($sscanf(line, "%s %s %s", word, name, value) == 3 && word == "#define") begin
        header[name] = parse_number(value);
      end
    end
    $fclose(fd);
    return 1;
  endfunction

  function automatic string header_path();
    string path;
    string cases;
    if ($value$plusargs("regs_h=%s", path)) return path;
    if ($value$plusargs("cases=%s", cases)) begin
      for (int i = 0; i + 15 <= cases.len(); i++) begin
        if (cases.substr(i, i + 14) == "/dv/tests/cases")
          return {cases.substr(0, i - 1), "/sw/hrx_regs.h"};
      end
    end
    return "../../../sw/hrx_regs.h";
  endfunction

  task automatic check_header_value(input string key, input bit [31:0] expected);
    if (!header.exists(key)) begin
      check(0, $sformatf("header lacks %s", key));
    end else begin
      check(header[key] == expected, $sformatf(
            "header %s = 0x%08h, expected 0x%08h", key, header[key], expected));
    end
  endtask

  // Offsets, resets and fields of the header against the table. Afterwards
  // every offset used by the test comes from the header.
  task automatic check_header();
    string key;
    string base_name;
    reg_t r;
    int index;
    foreach (reg_names[n]) begin
      r = regs[reg_names[n]];
      base_name = r.name;
      index = -1;
      foreach (array_base[a]) begin
        if (r.name.len() > a.len() && r.name.substr(
                0, a.len() - 1
            ) == a && r.name[a.len()] >= "0" && r.name[a.len()] <= "9") begin
          base_name = a;
          index = r.name.substr(a.len(), r.name.len() - 1).atoi();
        end
      end
      if (index < 0) begin
        key = {"HRX_", r.name, "_OFFSET"};
        check_header_value(key, r.offset);
        if (header.exists(key)) regs[r.name].offset = header[key];
        // The header holds the LOCK_CTRL and CDR_CTRL resets of both builds
        if (r.name == "LOCK_CTRL") begin
          check_header_value("HRX_LOCK_CTRL_RESET", 32'h0512_0326);
          check_header_value("HRX_LOCK_CTRL_RESET_16_SYMBOLS", 32'h0512_0329);
        end else if (r.name == "CDR_CTRL") begin
          check_header_value("HRX_CDR_CTRL_RESET", 32'h0008_0802);
          check_header_value("HRX_CDR_CTRL_RESET_16_SYMBOLS", 32'h0001_0802);
        end else if (r.kind inside {K_RO, K_RW, K_W1C, K_RWS} && r.name != "BUILD") begin
          check_header_value({"HRX_", r.name, "_RESET"}, r.reset);
        end
      end else if (index == 0) begin
        check_header_value({"HRX_", base_name, "_BASE"}, array_base[base_name]);
      end
      if (index >= 0 && header.exists({"HRX_", base_name, "_BASE"})) begin
        regs[r.name].offset = header[{"HRX_", base_name, "_BASE"}] + 4 * index;
      end
      reg_at[regs[r.name].offset] = n;
    end
    check_header_value("HRX_FFE_TAP_COUNT", 24);
    check_header_value("HRX_LVL_TARGET_COUNT", 16);
    check_header_value("HRX_FFE_TAP_LIVE_COUNT", 24);
    check_header_value("HRX_LVL_TARGET_LIVE_COUNT", 16);
    check_header_value("HRX_LVL_THR_LIVE_COUNT", 12);
    check_header_value("HRX_FFE_TAP_RESET", 0);
    for (int level = 0; level < 4; level++) begin
      check_header_value($sformatf("HRX_LVL_TARGET_RESET_LVL%0d", level), 32'(signed'(10'(tgt_image(
                         level)))));
    end

    // Fields, once per register or array
    foreach (fields[i]) begin
      base_name = fields[i].reg_name;
      foreach (array_base[a]) begin
        if (base_name.len() > a.len() && base_name.substr(
                0, a.len() - 1
            ) == a && base_name[a.len()] >= "0" && base_name[a.len()] <= "9")
          base_name = a;
      end
      if (base_name == "IRQ_STATUS" || base_name == "IRQ_ENABLE" || base_name == "IRQ_SET") begin
        base_name = "IRQ";
      end
      key = {"HRX_", base_name, "_", fields[i].name};
      check_header_value({key, "_MASK"},
                         32'(((33'd1 << (fields[i].hi + 1)) - 1) & ~((33'd1 << fields[i].lo) - 1)));
      check_header_value({key, "_SHIFT"}, fields[i].lo);
    end

    // Encodings of the package
    check_header_value("HRX_MODE_PAM4_53G", 32'(HRX_MODE_PAM4_53G));
    check_header_value("HRX_MODE_PAM4_26G", 32'(HRX_MODE_PAM4_26G));
    check_header_value("HRX_MODE_NRZ_26G", 32'(HRX_MODE_NRZ_26G));
    check_header_value("HRX_DETECT_SLICER", 32'(HRX_DETECT_SLICER));
    check_header_value("HRX_DETECT_DFE1", 32'(HRX_DETECT_DFE1));
    check_header_value("HRX_DETECT_MLSE", 32'(HRX_DETECT_MLSE));
    check_header_value("HRX_PRBS_OFF", 32'(HRX_PRBS_OFF));
    check_header_value("HRX_PRBS_7", 32'(HRX_PRBS_7));
    check_header_value("HRX_PRBS_15", 32'(HRX_PRBS_15));
    check_header_value("HRX_PRBS_31", 32'(HRX_PRBS_31));
    check_header_value("HRX_SEQ_STATE_RESET", 32'(HRX_SEQ_RESET));
    check_header_value("HRX_SEQ_STATE_WAIT_SD", 32'(HRX_SEQ_WAIT_SD));
    check_header_value("HRX_SEQ_STATE_FREQ", 32'(HRX_SEQ_FREQ));
    check_header_value("HRX_SEQ_STATE_PHASE", 32'(HRX_SEQ_PHASE));
    check_header_value("HRX_SEQ_STATE_ADAPT_LVL", 32'(HRX_SEQ_ADAPT_LVL));
    check_header_value("HRX_SEQ_STATE_ADAPT_FFE", 32'(HRX_SEQ_ADAPT_FFE));
    check_header_value("HRX_SEQ_STATE_ADAPT_TGT", 32'(HRX_SEQ_ADAPT_TGT));
    check_header_value("HRX_SEQ_STATE_DETECT", 32'(HRX_SEQ_DETECT));
    check_header_value("HRX_SEQ_STATE_LOCKED", 32'(HRX_SEQ_LOCKED));
    check_header_value("HRX_SEQ_STATE_EYE", 32'(HRX_SEQ_EYE));
    check_header_value("HRX_SEQ_STATE_TIMEOUT", 32'(HRX_SEQ_TIMEOUT));
    check_header_value("HRX_FFE_MAIN_POSITION_MAX", 23);
    check_header_value("HRX_LANE_SIDE_BASE", 'h200);
  endtask

  function automatic int off(input string name);
    return regs[name].offset;
  endfunction

  // Reference model state
  typedef enum int {
    M_IDLE,
    M_RESP,
    M_DONE,
    M_HIST
  } m_state_e;

  bit [31:0] m_shadow[int];
  bit [31:0] m_active[int];
  hrx_cfg_t m_cfg;
  bit m_pending;
  bit m_implicit;
  bit m_epoch;
  bit m_in_flight_q;
  bit m_ts_arm;
  bit [6:0] m_irq_status;
  bit [6:0] m_irq_enable;
  bit m_irq;
  m_state_e m_state;
  bit m_pready;
  bit m_pslverr;
  bit [31:0] m_prdata;
  bit m_wr_ok;
  hrx_mon_req_t m_req;
  int m_wr_addr;
  bit [31:0] m_wr_data;
  bit [3:0] m_wr_strb;
  bit m_access_prev;
  bit model_on = 0;

  // Cover counts of the cases the specification names
  int cov_commit_held = 0;
  int cov_commit_merged = 0;
  int cov_shadow_on_load = 0;
  int cov_commit_on_load = 0;
  int cov_commit_in_lane_reset = 0;
  int cov_implicit_load = 0;
  int cov_w1c_event = 0;
  int cov_held_in_apb_reset = 0;
  int cov_lane_err_after_release = 0;
  int cov_dropped = 0;
  int cov_lane_event_blocked = 0;
  int cov_loads = 0;
  int cov_commit_done = 0;
  int cov_hist_read = 0;
  int cov_hist_clearing_err = 0;
  int cov_hist_reset_err = 0;
  int cov_cnt_snapshot_clear = 0;

  function automatic bit [31:0] sext_image(input bit [31:0] image, input int sign_bit);
    bit [31:0] result;
    result = image;
    if (sign_bit >= 0 && image[sign_bit]) begin
      for (int b = sign_bit + 1; b < 32; b++) result[b] = 1'b1;
    end
    return result;
  endfunction

  function automatic bit [31:0] act(input string name);
    return m_active[off(name)];
  endfunction

  // Active bank image to the configuration struct, field by field
  function automatic hrx_cfg_t cfg_from_active();
    hrx_cfg_t c;
    bit [31:0] v;
    c = '0;
    c.lane.mode = hrx_mode_e'(act("MODE") [1:0]);
    c.lane.detect = hrx_detect_e'(act("DETECT") [1:0]);
    v = act("LANE_CTRL");
    c.lane.precode = v[0];
    c.lane.gray = v[1];
    c.lane.lowconf_margin = v[15:8];
    v = act("FFE_MAIN");
    c.ffe.main_pos = v[4:0];
    c.ffe.main_tap = v[24:16];
    c.ffe.pre1_tap = act("FFE_PRE1") [8:0];
    for (int j = 0; j < 24; j++) c.ffe.tap[j] = act($sformatf("FFE_TAP%0d", j)) [8:0];
    c.cdr.kp = act("CDR_KP") [4:0];
    c.cdr.ki = act("CDR_KI") [4:0];
    v = act("CDR_CTRL");
    c.cdr.acq_gear = v[3:0];
    c.cdr.slew = v[11:8];
    c.cdr.min_trans = v[23:16];
    c.cdr.pd_mask = act("CDR_PDMASK") [15:0];
    v = act("ADAPT_CTRL");
    c.adapt.tiadc_offset_en = v[0];
    c.adapt.tiadc_gain_en = v[1];
    c.adapt.tiadc_skew_en = v[2];
    c.adapt.lvl_en = v[3];
    c.adapt.ffe_en = v[4];
    c.adapt.tgt_en = v[5];
    c.adapt.ffe_sign_sign = v[8];
    c.adapt.decim = v[15:12];
    v = act("ADAPT_MU");
    c.adapt.mu_tiadc = v[3:0];
    c.adapt.mu_lvl = v[7:4];
    c.adapt.mu_ffe = v[11:8];
    c.adapt.mu_tgt = v[15:12];
    c.adapt.mu_skew = v[19:16];
    c.adapt.leak = v[23:20];
    for (int i = 0; i < 16; i++) c.adapt.target[i] = act($sformatf("LVL_TARGET%0d", i)) [9:0];
    c.seq.sd_debounce = act("SEQ_SD") [15:0];
    c.seq.t_freq = act("SEQ_FREQ") [19:0];
    c.seq.t_phase = act("SEQ_PHASE") [19:0];
    c.seq.t_adapt = act("SEQ_ADAPT") [19:0];
    c.seq.watchdog = act("SEQ_WATCHDOG") [23:0];
    v = act("LOCK_CTRL");
    c.seq.lock_window = v[3:0];
    c.seq.lock_good = v[7:4];
    c.seq.lock_fail = v[11:8];
    c.seq.lock_err_mag = v[23:16];
    c.seq.lock_margin = v[27:24];
    c.seq.lock_limit = act("LOCK_LIMIT") [15:0];
    c.ts.ts_pi_delay = act("TS_CTRL") [2:0];
    c.mon.pi_offset = act("EYE_PI_OFFSET") [6:0];
    c.mon.lvl_offset = act("EYE_LVL_OFFSET") [7:0];
    v = act("EYE_CTRL");
    c.mon.eye_en = v[0];
    c.mon.burst = v[15:8];
    c.mon.dwell = v[31:16];
    v = act("MON_CTRL");
    c.mon.prbs = hrx_prbs_e'(v[1:0]);
    c.mon.prbs_raw = v[2];
    c.mon.snr_window = v[7:4];
    return c;
  endfunction

  function automatic void model_reset_apb();
    foreach (reg_names[n]) begin
      if (regs[reg_names[n]].kind == K_RWS)
        m_shadow[regs[reg_names[n]].offset] = regs[reg_names[n]].reset;
    end
    m_pending = 0;
    m_irq_status = 0;
    m_irq_enable = 0;
    m_irq = 0;
    m_state = M_IDLE;
    m_pready = 0;
    m_pslverr = 0;
    m_prdata = 0;
    m_wr_ok = 0;
    m_req = '0;
    m_wr_addr = 0;
    m_wr_data = 0;
    m_wr_strb = 0;
  endfunction

  function automatic void model_reset_lane();
    foreach (reg_names[n]) begin
      if (regs[reg_names[n]].kind == K_RWS)
        m_active[regs[reg_names[n]].offset] = regs[reg_names[n]].reset;
    end
    m_cfg = cfg_from_active();
    m_implicit = 1;
    m_epoch = 0;
    m_in_flight_q = 0;
    m_ts_arm = 0;
  endfunction

  function automatic bit [31:0] byte_mask(input bit [3:0] strb);
    return {{8{strb[3]}}, {8{strb[2]}}, {8{strb[1]}}, {8{strb[0]}}};
  endfunction

  // Response of an access taken in this cycle
  function automatic void model_access(input int addr, input bit write, input bit [31:0] wdata,
                                       input bit [3:0] strb, output bit err,
                                       output bit [31:0] rdata);
    reg_t r;
    bit [31:0] merged;
    bit in_lane_reset;
    err = 0;
    rdata = 0;
    in_lane_reset = lane_rst_req;
    if (addr % 4 != 0 || !reg_at.exists(addr)) begin
      err = 1;
      return;
    end
    r = regs[reg_names[reg_at[addr]]];
    if (r.kind inside {K_LANE_RO, K_LANE_WO, K_LANE_RW} && in_lane_reset) begin
      err = 1;
      return;
    end
    if (write) begin
      if (r.kind inside {K_RO, K_LANE_RO}) err = 1;
      if (r.kind == K_RWS) begin
        merged = ((m_shadow[addr] & ~byte_mask(strb)) | (wdata & byte_mask(strb))) & r.mask;
        if ((r.name == "MODE" || r.name == "DETECT") && merged[1:0] == 3) err = 1;
        if (r.name == "FFE_MAIN" && merged[4:0] > 23) err = 1;
      end
      return;
    end
    case (r.kind)
      K_RO: begin
        if (r.name == "STATUS") begin
          rdata[0] = seq_csr_status.lock & !in_lane_reset;
          rdata[1] = seq_csr_status.sigdet & !in_lane_reset;
          rdata[2] = (m_epoch != out_csr_epoch) & !in_lane_reset;
          rdata[3] = m_pending;
          rdata[4] = seq_csr_status.timeout & !in_lane_reset;
          rdata[5] = in_lane_reset;
          rdata[6] = seq_csr_status.eye_active & !in_lane_reset;
          rdata[7] = out_csr_ts.valid & !in_lane_reset;
          rdata[11:8] = in_lane_reset ? 4'd0 : seq_csr_status.seq_state;
          rdata[12] = m_epoch & !in_lane_reset;
        end else begin
          rdata = r.reset;
        end
      end
      K_RW: rdata = 32'(m_irq_enable);
      K_W1C: rdata = 32'(m_irq_status);
      K_RWS: rdata = sext_image(m_shadow[addr], r.sign_bit);
      K_LANE_RO: begin
        if (addr == off("UI_COUNT_LO")) rdata = out_csr_ts.ui_count[31:0];
        else if (addr == off("UI_COUNT_HI")) rdata = out_csr_ts.ui_count[63:32];
        else if (addr == off("PI_PHASE")) rdata = 32'(out_csr_ts.pi_phase);
        else if (addr == off("LATENCY_UI")) rdata = 32'(out_csr_ts.latency_ui);
        else if (addr == off("CDR_FREQ")) rdata = 32'(signed'(lf_csr_status.freq));
        else if (addr == off("CDR_PPM")) rdata = 32'(signed'(lf_csr_status.ppm));
        else if (addr == off("PI_CODE")) begin
          rdata[6:0] = lf_csr_status.pi_code;
          rdata[8]   = lf_csr_status.sparse;
        end else if (r.name.substr(0, 11) == "FFE_TAP_LIVE") begin
          rdata = 32'(signed'(ffe_csr_taps[(addr-off("FFE_TAP_LIVE0"))/4]));
        end else if (r.name.substr(0, 14) == "LVL_TARGET_LIVE") begin
          rdata = 32'(signed'(lvl_csr_tbl.target[(addr-off("LVL_TARGET_LIVE0"))/4]));
        end else if (r.name.substr(0, 11) == "LVL_THR_LIVE") begin
          rdata = 32'(signed'(lvl_csr_tbl.thr[(addr-off("LVL_THR_LIVE0"))/4]));
        end else if (r.name.substr(0, 8) == "TRIM_LIVE") begin
          rdata[5:0]   = tiadc_csr_trim[(addr-off("TRIM_LIVE0"))/4].offset;
          rdata[13:8]  = tiadc_csr_trim[(addr-off("TRIM_LIVE0"))/4].gain;
          rdata[21:16] = tiadc_csr_trim[(addr-off("TRIM_LIVE0"))/4].skew;
        end else if (addr == off("PRBS_ERR_LO")) rdata = mon_csr_status.prbs_err[31:0];
        else if (addr == off("PRBS_ERR_HI")) rdata = mon_csr_status.prbs_err[63:32];
        else if (addr == off("PRBS_BITS_LO")) rdata = mon_csr_status.prbs_bits[31:0];
        else if (addr == off("PRBS_BITS_HI")) rdata = mon_csr_status.prbs_bits[63:32];
        else if (addr == off("LOWCONF_COUNT")) rdata = mon_csr_status.lowconf;
        else if (addr == off("SYMERR_COUNT")) rdata = mon_csr_status.symerr;
        else if (addr == off("PRBS_STATUS")) rdata = 32'(mon_csr_status.prbs_lock);
        else if (addr == off("SNR")) rdata = 32'(signed'(mon_csr_status.snr));
        else if (addr == off("EYE_ERR")) rdata = mon_csr_status.eye_err;
        else if (addr == off("EYE_COUNT")) rdata = mon_csr_status.eye_count;
        else if (addr == off("HIST_DATA") && mon_csr_status.hist_clearing) err = 1;
      end
      K_LANE_RW: begin
        if (addr == off("HIST_CTRL")) rdata = 32'(mon_csr_status.hist_clearing);
        else if (addr == off("HIST_ADDR")) rdata = 32'(mon_csr_status.hist_addr);
      end
      default: rdata = 0;
    endcase
  endfunction

  // One clock of the model, from the pins and the state before the edge
  function automatic void model_step();
    bit access;
    bit accept;
    bit complete;
    bit err;
    bit [31:0] rdata;
    bit commit_req;
    bit ts_req;
    bit [6:0] clear;
    bit [6:0] set;
    bit [6:0] enable_next;
    bit [6:0] events;
    bit in_flight;
    bit load;
    bit [31:0] bm;
    bit was_hist;
    reg_t r;

    access = psel & penable;
    accept = apb_rst_n && m_state == M_IDLE && access && !apb_rst_req;
    complete = apb_rst_n && m_state == M_RESP && access;
    commit_req = 0;
    ts_req = 0;
    clear = 0;
    set = 0;
    enable_next = m_irq_enable;

    // Commit, taking the shadows as they were before this edge
    in_flight = m_epoch != out_csr_epoch;
    load = (m_pending || m_implicit) && !in_flight && !apb_rst_req && !lane_rst_req;
    if (load && lane_rst_n) begin
      m_active = m_shadow;
      m_cfg = cfg_from_active();
    end

    // Write effects on the completing edge
    if (complete && m_wr_ok) begin
      r  = regs[reg_names[reg_at[m_wr_addr]]];
      bm = byte_mask(m_wr_strb);
      case (r.kind)
        K_RWS: m_shadow[m_wr_addr] = ((m_shadow[m_wr_addr] & ~bm) | (m_wr_data & bm)) & r.mask;
        K_W1C: clear = m_wr_data[6:0] & bm[6:0];
        K_RW: enable_next = (m_irq_enable & ~bm[6:0]) | (m_wr_data[6:0] & bm[6:0]);
        K_WO: begin
          if (r.name == "COMMIT") commit_req = m_wr_strb[0] & m_wr_data[0];
          if (r.name == "IRQ_SET") set = m_wr_data[6:0] & bm[6:0];
        end
        K_LANE_WO: if (r.name == "TS_CAPTURE") ts_req = m_wr_strb[0] & m_wr_data[0];
        default: ;
      endcase
    end

    // Cover
    if (load) begin
      cov_loads++;
      if (m_implicit) cov_implicit_load++;
      if (m_implicit && m_pending) cov_commit_merged++;
      if (complete && m_wr_ok && regs[reg_names[reg_at[m_wr_addr]]].kind == K_RWS)
        cov_shadow_on_load++;
      if (commit_req) cov_commit_on_load++;
    end
    if (commit_req && in_flight) cov_commit_held++;
    if (commit_req && lane_rst_req) cov_commit_in_lane_reset++;

    // Interrupt events
    events = {
      mon_csr_status.eye_done_event,
      out_csr_ts.done_event,
      m_in_flight_q && !in_flight,
      seq_csr_status.timeout_event,
      seq_csr_status.los_event,
      seq_csr_status.lol_event,
      seq_csr_status.lock_event
    };
    if (lane_rst_req) begin
      if (events != 0) cov_lane_event_blocked++;
      events = 0;
    end
    if ((clear & events) != 0) cov_w1c_event++;
    if (events[4]) cov_commit_done++;

    // APB response
    if (accept) begin
      model_access(int'(paddr), pwrite, pwdata, pstrb, err, rdata);
      if (m_access_prev) cov_held_in_apb_reset++;
      if (err && rst_pin_n && lane_rst_req && reg_at.exists(
              int'(paddr)
          ) && regs[reg_names[reg_at[int'(paddr)]]].kind inside {K_LANE_RO, K_LANE_WO}) begin
        cov_lane_err_after_release++;
      end
    end

    // Lane side
    if (lane_rst_n) begin
      m_epoch ^= load;
      if (load) m_implicit = 0;
      m_in_flight_q = in_flight;
      m_ts_arm = ts_req && !lane_rst_req;
    end else begin
      model_reset_lane();
    end

    // APB side
    if (apb_rst_n) begin
      if (commit_req) m_pending = 1;
      else if (load) m_pending = 0;
      m_irq_status = (m_irq_status & ~clear) | set | events;
      m_irq_enable = enable_next;
      m_irq = |(m_irq_status & m_irq_enable);
      m_req = '0;
      was_hist = m_state == M_HIST;
      case (m_state)
        M_IDLE:  if (accept) m_state = M_RESP;
        M_RESP:  m_state = access ? M_DONE : M_IDLE;
        M_HIST:  if (lane_rst_req || mon_csr_rsp.hist_valid) m_state = M_RESP;
        default: if (!access) m_state = M_IDLE;
      endcase
      if (accept) begin
        m_pready  = 1;
        m_pslverr = err;
        m_prdata  = (pwrite || err) ? 0 : rdata;
        m_wr_ok   = pwrite && !err;
        m_wr_addr = int'(paddr);
        m_wr_data = pwdata;
        m_wr_strb = pstrb;
        if (!err && int'(paddr) == off("HIST_DATA")) begin
          m_state = M_HIST;
          m_pready = 0;
          m_req.hist_read = 1;
          cov_hist_read++;
        end
        if (err && !pwrite && int'(paddr) == off("HIST_DATA") && !lane_rst_req) begin
          cov_hist_clearing_err++;
        end
        if (!err && pwrite) begin
          bm = byte_mask(pstrb);
          if (int'(paddr) == off("CNT_CTRL")) begin
            m_req.cnt_snapshot = pstrb[0] & pwdata[0];
            m_req.cnt_clear = pstrb[0] & pwdata[1];
            if (m_req.cnt_snapshot && m_req.cnt_clear) cov_cnt_snapshot_clear++;
          end
          if (int'(paddr) == off("HIST_CTRL")) m_req.hist_clear = pstrb[0] & pwdata[0];
          if (int'(paddr) == off("HIST_ADDR")) begin
            m_req.hist_addr_write = 1;
            m_req.hist_addr = 10'(((32'(mon_csr_status.hist_addr) & ~bm) | (pwdata & bm)));
          end
        end
      end else if (was_hist && (lane_rst_req || mon_csr_rsp.hist_valid)) begin
        m_pready  = 1;
        m_pslverr = lane_rst_req;
        m_prdata  = lane_rst_req ? 0 : mon_csr_rsp.hist_data;
        if (lane_rst_req) cov_hist_reset_err++;
      end else begin
        m_pready  = 0;
        m_pslverr = 0;
        m_prdata  = 0;
      end
    end else begin
      model_reset_apb();
    end
    m_access_prev = access;
  endfunction

  // HIST_ADDR travels only with its write strobe
  function automatic bit req_matches(input hrx_mon_req_t seen, input hrx_mon_req_t expected);
    return seen.cnt_snapshot === expected.cnt_snapshot && seen.cnt_clear === expected.cnt_clear &&
        seen.hist_clear === expected.hist_clear && seen.hist_read === expected.hist_read &&
        seen.hist_addr_write === expected.hist_addr_write &&
        (!expected.hist_addr_write || seen.hist_addr === expected.hist_addr);
  endfunction

  always @(negedge clk) begin
    cycle_count++;
    if (cycle_count > MAX_CYCLES) begin
      $display("FAIL watchdog at cycle %0d", cycle_count);
      $display("%0d passed, %0d failed", passed, failed + 1);
      $fatal(1, "watchdog");
    end
    if (model_on) begin
      if (!apb_rst_n) model_reset_apb();
      if (!lane_rst_n) model_reset_lane();
      check(
          pready === m_pready && pslverr === m_pslverr && prdata === m_prdata && irq === m_irq &&
                csr_lane_epoch === m_epoch && csr_out_ts_arm === m_ts_arm &&
                csr_lane_cfg === m_cfg && req_matches(
          csr_mon_req, m_req), $sformatf(
          "pready %b/%b pslverr %b/%b prdata %08h/%08h irq %b/%b epoch %b/%b arm %b/%b cfg %s mon_req %h/%h",
          pready,
          m_pready,
          pslverr,
          m_pslverr,
          prdata,
          m_prdata,
          irq,
          m_irq,
          csr_lane_epoch,
          m_epoch,
          csr_out_ts_arm,
          m_ts_arm,
          csr_lane_cfg === m_cfg ? "ok" : "differs",
          csr_mon_req,
          m_req
          ));
      model_step();
    end
  end

  // Lane status inputs
  bit random_status = 1;
  int event_rate = 16;
  bit force_w1c_collision = 0;

  always @(posedge clk) begin
    #1;
    if (random_status) begin
      seq_csr_status.lock = 1'($urandom);
      seq_csr_status.sigdet = 1'($urandom);
      seq_csr_status.timeout = 1'($urandom);
      seq_csr_status.eye_active = 1'($urandom);
      seq_csr_status.seq_state = hrx_seq_state_e'($urandom_range(0, 10));
      seq_csr_status.lock_event = $urandom_range(0, event_rate - 1) == 0;
      seq_csr_status.lol_event = $urandom_range(0, event_rate - 1) == 0;
      seq_csr_status.los_event = $urandom_range(0, event_rate - 1) == 0;
      seq_csr_status.timeout_event = $urandom_range(0, event_rate - 1) == 0;
      seq_csr_status.eye_done_event = $urandom_range(0, event_rate - 1) == 0;
      lf_csr_status = {$urandom, $urandom};
      out_csr_ts = {$urandom, $urandom, $urandom, $urandom};
      out_csr_ts.done_event = $urandom_range(0, event_rate - 1) == 0;
      for (int j = 0; j < HRX_FFE_TAPS; j++) ffe_csr_taps[j] = hrx_tap_t'($urandom);
      for (int i = 0; i < HRX_TARGETS; i++) lvl_csr_tbl.target[i] = hrx_tgt_t'($urandom);
      for (int i = 0; i < HRX_THRESHOLDS; i++) lvl_csr_tbl.thr[i] = hrx_tgt_t'($urandom);
      for (int s = 0; s < ADC_SLICES; s++) tiadc_csr_trim[s] = hrx_trim_t'($urandom);
    end else begin
      seq_csr_status = '0;
      out_csr_ts = '0;
    end
    if (force_w1c_collision && pready && psel && penable && pwrite && paddr == off(
            "IRQ_STATUS"
        )) begin
      seq_csr_status.lock_event = 1;
      seq_csr_status.lol_event  = 1;
    end
  end

  // Monitor stand-in: clear sweep, HIST_ADDR and histogram answers in the
  // cycle after the request or one later, with random counter values
  int hist_sweep_left = HIST_SWEEP;
  int hist_answer_in = 0;
  int hist_answer_delay = -1;
  hrx_mon_req_t mon_req_seen = '0;

  always @(negedge clk) mon_req_seen <= csr_mon_req;

  always @(posedge clk) begin
    #1;
    if (!lane_rst_n) begin
      mon_csr_status = '0;
      mon_csr_rsp = '0;
      hist_sweep_left = HIST_SWEEP;
      hist_answer_in = 0;
    end else begin
      mon_csr_rsp = '0;
      if (hist_answer_in > 0) begin
        hist_answer_in--;
        if (hist_answer_in == 0) begin
          mon_csr_rsp.hist_valid = 1'b1;
          mon_csr_rsp.hist_data  = $urandom;
        end
      end
      if (mon_req_seen.hist_read) begin
        hist_answer_in = (hist_answer_delay >= 0) ? hist_answer_delay : $urandom_range(0, 1);
        if (hist_answer_in == 0) begin
          mon_csr_rsp.hist_valid = 1'b1;
          mon_csr_rsp.hist_data  = $urandom;
        end
      end
      if (hist_sweep_left > 0) hist_sweep_left--;
      if (mon_req_seen.hist_clear) hist_sweep_left = HIST_SWEEP;
      if (mon_req_seen.hist_addr_write) mon_csr_status.hist_addr = mon_req_seen.hist_addr;
      if (random_status) begin
        mon_csr_status.prbs_err = {$urandom, $urandom};
        mon_csr_status.prbs_bits = {$urandom, $urandom};
        mon_csr_status.lowconf = $urandom;
        mon_csr_status.symerr = $urandom;
        mon_csr_status.prbs_lock = 1'($urandom);
        mon_csr_status.snr = 16'($urandom);
        mon_csr_status.eye_err = $urandom;
        mon_csr_status.eye_count = $urandom;
        mon_csr_status.eye_done_event = $urandom_range(0, event_rate - 1) == 0;
      end
    end
    mon_csr_status.hist_clearing = !lane_rst_n || hist_sweep_left > 0;
  end

  // APB master
  bit [31:0] last_rdata;
  bit last_err;
  bit last_done;
  int last_wait;

  task automatic next_cycle();
    @(posedge clk);
    #2;
  endtask

  task automatic apb_idle(input int cycles);
    psel = 0;
    penable = 0;
    repeat (cycles) next_cycle();
  endtask

  // One transfer. It is dropped when presetn falls, like a master in the
  // same reset would drop it.
  task automatic apb_xfer(input int addr, input bit write, input bit [31:0] wdata,
                          input bit [3:0] strb);
    last_done  = 0;
    last_err   = 0;
    last_rdata = 0;
    last_wait  = 0;
    while (!presetn_pin) next_cycle();
    paddr = HRX_APB_AW'(addr);
    pwrite = write;
    pwdata = write ? wdata : $urandom;
    pstrb = write ? strb : 4'h0;
    pprot = 3'($urandom);
    psel = 1;
    penable = 0;
    next_cycle();
    penable = 1;
    forever begin
      @(negedge clk);
      if (pready) begin
        last_done  = 1;
        last_err   = pslverr;
        last_rdata = prdata;
      end
      @(posedge clk);
      #2;
      if (last_done) break;
      last_wait++;
      if (!presetn_pin) begin
        cov_dropped++;
        break;
      end
      if (last_wait > 40) begin
        check(0, $sformatf("transfer to 0x%03h hung", addr));
        break;
      end
    end
    psel = 0;
    penable = 0;
  endtask

  task automatic apb_read(input int addr);
    apb_xfer(addr, 0, 0, 0);
  endtask

  task automatic apb_write(input int addr, input bit [31:0] data, input bit [3:0] strb = 4'hF);
    apb_xfer(addr, 1, data, strb);
  endtask

  // Directed expectations from the specification, beside the cycle model
  task automatic expect_read(input int addr, input bit [31:0] data, input bit err,
                             input string what);
    apb_read(addr);
    check(last_done && last_err == err && (err || last_rdata == data), $sformatf(
          "%s: read 0x%03h gave %08h err %b, expected %08h err %b",
          what,
          addr,
          last_rdata,
          last_err,
          data,
          err
          ));
  endtask

  task automatic expect_write(input int addr, input bit [31:0] data, input bit [3:0] strb,
                              input bit err, input string what);
    apb_write(addr, data, strb);
    check(last_done && last_err == err, $sformatf(
          "%s: write 0x%03h err %b, expected %b", what, addr, last_err, err));
  endtask

  task automatic lane_reset(input int cycles);
    rst_pin_n = 0;
    repeat (cycles) next_cycle();
    rst_pin_n = 1;
  endtask

  task automatic wait_commit_idle();
    int guard = 0;
    while ((m_pending || m_implicit || csr_lane_epoch != out_csr_epoch) && guard < 1000) begin
      next_cycle();
      guard++;
    end
    check(guard < 1000, "commit never left flight");
  endtask

  function automatic bit [31:0] random_data();
    case ($urandom_range(
        0, 3
    ))
      0: return 0;
      1: return 32'hFFFF_FFFF;
      default: return $urandom;
    endcase
  endfunction

  function automatic int random_addr();
    int pick;
    pick = $urandom_range(0, 99);
    if (pick < 55) return regs[reg_names[$urandom_range(0, reg_names.size()-1)]].offset;
    if (pick < 65) return off("COMMIT");
    if (pick < 70) return off("IRQ_STATUS");
    if (pick < 75) return off("TS_CAPTURE");
    if (pick < 90) return 4 * $urandom_range(0, 1023);
    return $urandom_range(0, 4095);
  endfunction

  // Tests
  task automatic test_reset_values();
    random_status = 0;
    apb_idle(1);
    apb_write(off("IRQ_STATUS"), 32'h7F);
    foreach (reg_names[n]) begin
      if (regs[reg_names[n]].kind inside {K_RO, K_RW, K_W1C, K_RWS} &&
          reg_names[n] != "STATUS") begin
        expect_read(regs[reg_names[n]].offset, regs[reg_names[n]].kind == K_RWS ? sext_image(
                    regs[reg_names[n]].reset, regs[reg_names[n]].sign_bit
                    ) : regs[reg_names[n]].reset, 0, {"reset value of ", reg_names[n]});
      end
    end
    expect_read(off("COMMIT"), 0, 0, "COMMIT reads zero");
    expect_read(off("IRQ_SET"), 0, 0, "IRQ_SET reads zero");
    expect_read(off("TS_CAPTURE"), 0, 0, "TS_CAPTURE reads zero");
    random_status = 1;
  endtask

  task automatic test_map_sweep();
    bit [31:0] data;
    for (int addr = 0; addr < 4096; addr += 4) begin
      apb_read(addr);
      if (addr != off("HIST_DATA")) begin
        check(last_done && (last_err == !reg_at.exists(addr)), $sformatf(
              "read of 0x%03h error %b", addr, last_err));
      end
      data = random_data();
      if (addr == off("MODE") || addr == off("DETECT")) data[1:0] = 2'($urandom_range(0, 2));
      if (addr == off("FFE_MAIN")) data[4:0] = 5'($urandom_range(0, 23));
      apb_write(addr, data, 4'($urandom));
    end
    for (int k = 0; k < 64; k++) begin
      apb_xfer(4 * $urandom_range(0, 1023) + $urandom_range(1, 3), 1'($urandom), $urandom,
               4'($urandom));
      check(last_done && last_err, "misaligned access answers PSLVERR");
    end
  endtask

  // Monitor registers through the request and status ports
  task automatic test_monitor();
    random_status = 0;
    apb_idle(HIST_SWEEP + 4);
    mon_csr_status.prbs_err = 64'h0123_4567_89AB_CDEF;
    mon_csr_status.snr = 16'hF280;
    next_cycle();
    expect_read(off("PRBS_ERR_LO"), 32'h89AB_CDEF, 0, "PRBS_ERR_LO is the low half");
    expect_read(off("PRBS_ERR_HI"), 32'h0123_4567, 0, "PRBS_ERR_HI is the high half");
    expect_read(off("SNR"), 32'hFFFF_F280, 0, "SNR sign-extends");
    expect_write(off("CNT_CTRL"), 3, 4'hF, 0, "CNT_CTRL snapshot and clear");
    expect_write(off("CNT_CTRL"), 3, 4'hE, 0, "CNT_CTRL without byte 0");
    expect_write(off("HIST_ADDR"), 32'h0000_0235, 4'hF, 0, "HIST_ADDR write");
    expect_read(off("HIST_ADDR"), 32'h0000_0235, 0, "HIST_ADDR reads back");
    expect_write(off("HIST_ADDR"), 32'h0000_0100, 4'h2, 0, "HIST_ADDR level byte alone");
    expect_read(off("HIST_ADDR"), 32'h0000_0135, 0, "HIST_ADDR keeps the bin");
    for (int delay = 0; delay <= 1; delay++) begin
      hist_answer_delay = delay;
      apb_read(off("HIST_DATA"));
      check(
          last_done && !last_err && last_wait == delay + 3, $sformatf(
          "HIST_DATA with the answer %0d cycles after the request took %0d waits", delay, last_wait
          ));
    end
    expect_write(off("HIST_CTRL"), 1, 4'hF, 0, "HIST_CTRL starts a sweep");
    expect_read(off("HIST_CTRL"), 1, 0, "HIST_CTRL reads clearing");
    expect_read(off("HIST_DATA"), 0, 1, "HIST_DATA during the sweep");
    apb_idle(HIST_SWEEP);
    expect_read(off("HIST_CTRL"), 0, 0, "HIST_CTRL after the sweep");

    // Lane reset request in the cycle after the accept, while the read waits
    hist_answer_delay = 1;
    fork
      begin
        repeat (2) next_cycle();
        lane_reset(3);
      end
    join_none
    apb_read(off("HIST_DATA"));
    check(last_done && last_err && last_rdata == 0, "HIST_DATA ended by the lane reset");
    hist_answer_delay = -1;
    apb_idle(HIST_SWEEP + 4);
    random_status = 1;
  endtask

  task automatic test_shadow_rw();
    bit [31:0] data;
    bit [ 3:0] strb;
    foreach (reg_names[n]) begin
      if (regs[reg_names[n]].kind != K_RWS) continue;
      repeat (3) begin
        data = random_data();
        strb = $urandom_range(0, 2) == 0 ? 4'($urandom) : 4'hF;
        apb_write(regs[reg_names[n]].offset, data, strb);
        apb_read(regs[reg_names[n]].offset);
      end
    end

    // Reserved encodings
    apb_write(off("MODE"), 2, 4'h1);
    expect_write(off("MODE"), 3, 4'h1, 1, "MODE 3 is reserved");
    expect_read(off("MODE"), 2, 0, "MODE unchanged after reserved write");
    expect_write(off("MODE"), 3, 4'hE, 0, "MODE byte 0 not strobed");
    expect_write(off("DETECT"), 32'hFFFF_FFFF, 4'hF, 1, "DETECT 3 is reserved");
    apb_write(off("FFE_MAIN"), 32'h0123_0017, 4'hF);
    expect_read(off("FFE_MAIN"), 32'hFF23_0017, 0, "FFE_MAIN tap sign-extends");
    expect_write(off("FFE_MAIN"), 32'h0055_0018, 4'hF, 1, "FFE_MAIN position 24 is reserved");
    expect_read(off("FFE_MAIN"), 32'hFF23_0017, 0, "FFE_MAIN unchanged after reserved write");
    expect_write(off("FFE_MAIN"), 32'h0055_0018, 4'h4, 0, "FFE_MAIN tap byte alone");
    expect_read(off("FFE_MAIN"), 32'hFF55_0017, 0, "FFE_MAIN byte write");
    apb_write(off("FFE_MAIN"), 32'h00A0_0000, 4'hF);
    expect_read(off("FFE_MAIN"), 32'h00A0_0000, 0, "FFE_MAIN positive tap");
    apb_write(off("EYE_PI_OFFSET"), 32'h0000_0040);
    expect_read(off("EYE_PI_OFFSET"), 32'hFFFF_FFC0, 0, "EYE_PI_OFFSET sign-extends");
    apb_write(off("LVL_TARGET5"), 32'h0000_0200);
    expect_read(off("LVL_TARGET5"), 32'hFFFF_FE00, 0, "LVL_TARGET sign-extends");
    expect_write(off("ID"), 0, 4'hF, 1, "ID is read-only");
    expect_write(off("STATUS"), 0, 4'hF, 1, "STATUS is read-only");
    expect_write(off("BUILD"), 0, 4'h0, 1, "BUILD is read-only without strobes");
    expect_write(off("UI_COUNT_LO"), 0, 4'hF, 1, "UI_COUNT_LO is read-only");
  endtask

  task automatic test_irq();
    random_status = 0;
    apb_idle(2);
    wait_commit_idle();
    apb_write(off("IRQ_STATUS"), 32'h7F);
    expect_read(off("IRQ_STATUS"), 0, 0, "IRQ_STATUS clear");
    apb_write(off("IRQ_ENABLE"), 32'h7F);
    for (int b = 0; b < 7; b++) begin
      apb_write(off("IRQ_SET"), 1 << b);
      expect_read(off("IRQ_STATUS"), 1 << b, 0, "IRQ_SET sets one bit");
      check(irq === 1'b1, "irq follows IRQ_SET");
      apb_write(off("IRQ_ENABLE"), ~(1 << b), 4'h1);
      check(irq === 1'b0, "irq off with the bit disabled");
      apb_write(off("IRQ_ENABLE"), 32'h7F);
      apb_write(off("IRQ_STATUS"), 1 << b, 4'h0);
      expect_read(off("IRQ_STATUS"), 1 << b, 0, "W1C needs its strobe");
      apb_write(off("IRQ_STATUS"), 1 << b);
      check(irq === 1'b0, "irq off after W1C");
    end
    force_w1c_collision = 1;
    apb_write(off("IRQ_SET"), 32'h7F);
    apb_write(off("IRQ_STATUS"), 32'h7F);
    force_w1c_collision = 0;
    expect_read(off("IRQ_STATUS"), 32'h03, 0, "event wins over W1C");
    apb_write(off("IRQ_STATUS"), 32'h7F);
    random_status = 1;
  endtask

  // The directed timing below assumes the lane latency of the design
  task automatic test_commit();
    int t0;
    int saved_latency;
    random_status = 0;
    apb_idle(40);
    wait_commit_idle();
    apb_idle(LAT_MAX);
    saved_latency = lane_latency;
    lane_latency  = HRX_LANE_LAT;
    apb_write(off("MODE"), 1);
    apb_write(off("LANE_CTRL"), 32'h0000_1203);
    check(csr_lane_cfg.lane.mode == HRX_MODE_PAM4_53G, "shadow write leaves the active bank");
    apb_write(off("COMMIT"), 1);
    next_cycle();
    check(csr_lane_cfg.lane.mode == HRX_MODE_PAM4_26G && csr_lane_cfg.lane.lowconf_margin == 8'h12,
          "commit loads the active bank");
    expect_read(off("STATUS"), 32'(csr_lane_epoch) << 12 | 32'h4, 0, "STATUS during flight");

    // Held while in flight, merged, shadows taken by the held commit
    apb_write(off("MODE"), 2);
    apb_write(off("COMMIT"), 1);
    apb_write(off("DETECT"), 0);
    apb_write(off("COMMIT"), 1);
    check(csr_lane_cfg.lane.mode == HRX_MODE_PAM4_26G, "active bank holds while in flight");
    expect_read(off("STATUS"), 32'(csr_lane_epoch) << 12 | 32'hC, 0, "STATUS busy and pending");
    t0 = 0;
    while (csr_lane_epoch != out_csr_epoch && t0 < 200) begin
      next_cycle();
      t0++;
    end
    check(csr_lane_cfg.lane.mode == HRX_MODE_PAM4_26G, "held commit waits for the port");
    next_cycle();
    check(
        csr_lane_cfg.lane.mode == HRX_MODE_NRZ_26G && csr_lane_cfg.lane.detect == HRX_DETECT_SLICER,
        "held commit fires in the first cycle after flight");
    wait_commit_idle();
    apb_idle(LAT_MAX);
    lane_latency  = saved_latency;
    random_status = 1;
  endtask

  // Shadow write and COMMIT that complete on the edge of a load
  task automatic test_load_edge();
    apb_idle(40);
    wait_commit_idle();
    for (int shift = 1; shift <= 6; shift++) begin
      int guard = 0;
      apb_write(off("COMMIT"), 1);
      apb_write(off("COMMIT"), 1);
      while (lane_epoch_line[lane_latency-1-shift] == out_csr_epoch && guard < 200) begin
        next_cycle();
        guard++;
      end
      apb_write(off("CDR_KP"), $urandom_range(0, 31));
      apb_write(off("COMMIT"), 1);
      wait_commit_idle();
    end
    random_status = 1;
  endtask

  task automatic test_lane_reset();
    // Lane-side access in the first cycle after rst_n rises
    wait_commit_idle();
    rst_pin_n = 0;
    repeat (4) next_cycle();
    apb_write(off("MODE"), 0);
    apb_write(off("COMMIT"), 1);
    expect_write(off("TS_CAPTURE"), 1, 4'h1, 1, "TS_CAPTURE during lane reset");
    expect_read(off("STATUS"), 32'h28, 0, "STATUS in lane reset");
    rst_pin_n = 1;
    apb_read(off("UI_COUNT_LO"));
    check(last_err, "lane-side read right after rst_n rises");
    for (int k = 0; k < 6; k++) apb_read(off("UI_COUNT_HI"));
    check(!last_err, "lane-side read after lane release");
    wait_commit_idle();
    check(csr_lane_cfg.lane.mode == HRX_MODE_PAM4_53G, "implicit commit takes the shadows");
    expect_write(off("TS_CAPTURE"), 1, 4'h1, 0, "TS_CAPTURE out of reset");
  endtask

  // STATUS read at every offset from the fall of rst_n, with a commit in
  // flight, so one read lands where the request is seen but the lane has not
  // yet entered reset
  task automatic test_status_reset_window();
    for (int delay = 0; delay < 6; delay++) begin
      wait_commit_idle();
      apb_write(off("COMMIT"), 1);
      next_cycle();
      rst_pin_n = 0;
      repeat (delay) next_cycle();
      apb_read(off("STATUS"));
      check(last_done && (last_rdata[5] == 0 || last_rdata[12] == 0 && last_rdata[2] == 0),
            $sformatf("STATUS %08h shows epoch or commit_busy in lane reset", last_rdata));
      repeat (4) next_cycle();
      rst_pin_n = 1;
    end
    wait_commit_idle();
  endtask

  task automatic test_apb_reset();
    bit seen_pready;
    // Transfer dropped when presetn falls, held commit dropped, access in
    // the first cycle after presetn rises
    random_status = 0;
    apb_idle(40);
    wait_commit_idle();
    apb_write(off("IRQ_ENABLE"), 32'h7F);
    apb_write(off("MODE"), 1);
    apb_write(off("COMMIT"), 1);
    apb_write(off("COMMIT"), 1);
    presetn_pin = 0;
    next_cycle();
    paddr = HRX_APB_AW'(off("ID"));
    pwrite = 0;
    psel = 1;
    penable = 0;
    next_cycle();
    penable = 1;
    seen_pready = 0;
    repeat (4) begin
      @(negedge clk);
      seen_pready |= pready;
      next_cycle();
    end
    check(!seen_pready, "no pready while the APB side enters reset");
    if (!seen_pready) cov_dropped++;
    psel = 0;
    penable = 0;
    repeat (2) next_cycle();
    presetn_pin = 1;
    expect_read(off("MODE"), 0, 0, "first access after presetn rises");
    check(last_wait >= 2, "access held while the APB side is in reset");
    expect_read(off("IRQ_ENABLE"), 0, 0, "IRQ_ENABLE cleared by presetn");
    while (csr_lane_epoch != out_csr_epoch) next_cycle();
    apb_idle(4);
    expect_read(off("STATUS"), 32'(csr_lane_epoch) << 12, 0, "held commit dropped by presetn");
    check(csr_lane_cfg.lane.mode == HRX_MODE_PAM4_26G, "lane keeps its bank through presetn");
    random_status = 1;
  endtask

  // Resets released one after the other: the implicit commit waits for the
  // APB side, and a held commit whose flight ends while presetn is being
  // seen never loads
  task automatic test_staggered_reset();
    for (int order = 0; order < 2; order++) begin
      rst_pin_n   = 0;
      presetn_pin = 0;
      repeat (4) next_cycle();
      if (order == 0) rst_pin_n = 1;
      else presetn_pin = 1;
      repeat (20) next_cycle();
      check(csr_lane_epoch == 1'b0 || order == 1,
            "no implicit commit while the APB side is in reset");
      rst_pin_n   = 1;
      presetn_pin = 1;
      apb_idle(10);
      check(csr_lane_epoch == 1'b1, "implicit commit after both resets");
      wait_commit_idle();
    end
    for (int shift = 1; shift <= 3; shift++) begin
      int guard = 0;
      apb_write(off("COMMIT"), 1);
      apb_write(off("COMMIT"), 1);
      while (lane_epoch_line[lane_latency-1-shift] == out_csr_epoch && guard < 200) begin
        next_cycle();
        guard++;
      end
      presetn_pin = 0;
      repeat (6) next_cycle();
      presetn_pin = 1;
      apb_idle(10);
      wait_commit_idle();
    end
  endtask

  // A master that keeps the access phase after pready gets one answer only
  task automatic test_held_access();
    int answers;
    apb_idle(2);
    for (int write = 0; write < 2; write++) begin
      answers = 0;
      paddr = HRX_APB_AW'(write ? off("COMMIT") : off("ID"));
      pwrite = 1'(write);
      pwdata = 1;
      pstrb = 4'hF;
      psel = 1;
      penable = 0;
      next_cycle();
      penable = 1;
      repeat (6) begin
        @(negedge clk);
        answers += int'(pready);
        next_cycle();
      end
      psel = 0;
      penable = 0;
      next_cycle();
      check(answers == 1, $sformatf("held access answered %0d times", answers));
    end
    wait_commit_idle();
  endtask

  task automatic test_random(input int transfers);
    int addr;
    bit [31:0] data;
    for (int t = 0; t < transfers; t++) begin
      addr = random_addr();
      data = random_data();
      if ($urandom_range(0, 3) != 0) begin
        if (addr == off("MODE") || addr == off("DETECT")) data[1:0] = 2'($urandom_range(0, 2));
        if (addr == off("FFE_MAIN")) data[4:0] = 5'($urandom_range(0, 23));
      end
      if (addr == off("COMMIT") || addr == off("TS_CAPTURE")) data[0] = 1'b1;
      if ($urandom_range(0, 1999) == 0) begin
        fork
          begin
            repeat ($urandom_range(0, 3)) next_cycle();
            rst_pin_n = 0;
            repeat ($urandom_range(1, 30)) next_cycle();
            rst_pin_n = 1;
          end
        join_none
      end
      if ($urandom_range(0, 2999) == 0) begin
        fork
          begin
            repeat ($urandom_range(0, 3)) next_cycle();
            presetn_pin = 0;
            repeat ($urandom_range(1, 30)) next_cycle();
            presetn_pin = 1;
          end
        join_none
      end
      apb_xfer(addr, 1'($urandom), data, $urandom_range(0, 3) == 0 ? 4'($urandom) : 4'hF);
      if ($urandom_range(0, 3) == 0) apb_idle($urandom_range(1, 4));
    end
    apb_idle(40);
  endtask

  string path;
  int transfers;

  initial begin
    build_table();
    path = header_path();
    if (!load_header(path)) begin
      check(0, {"cannot open register header ", path});
    end else begin
      check_header();
    end
    if (!$value$plusargs("transfers=%d", transfers)) transfers = 60000;
    if ($value$plusargs("lane_latency=%d", lane_latency)) begin
      if (lane_latency < 7 || lane_latency > LAT_MAX) lane_latency = HRX_LANE_LAT;
    end

    // Power-up with both pins low
    #1;
    rst_pin_n   = 0;
    presetn_pin = 0;
    #1;
    model_reset_apb();
    model_reset_lane();
    begin
      hrx_cfg_t build_default;
      build_default = HRX_CFG_DEFAULT;
      build_default.seq.lock_window = 4'(LOCK_WINDOW);
      build_default.cdr.min_trans = 8'(MIN_TRANS);
      check(m_cfg === build_default, "register reset values match the build's defaults");
    end
    model_on = 1;
    repeat (4) next_cycle();
    rst_pin_n   = 1;
    presetn_pin = 1;
    apb_read(off("ID"));
    check(last_done && last_rdata == 32'h4852_5801, "ID in the first cycle after power-up");

    $display("reset values at cycle %0d", cycle_count);
    test_reset_values();
    // Before the map sweep, so the implicit commit of its lane reset loads
    // only reset values
    $display("test_monitor at cycle %0d", cycle_count);
    test_monitor();
    $display("map sweep at cycle %0d", cycle_count);
    test_map_sweep();
    $display("test_shadow_rw at cycle %0d", cycle_count);
    test_shadow_rw();
    $display("test_irq at cycle %0d", cycle_count);
    test_irq();
    $display("test_commit at cycle %0d", cycle_count);
    test_commit();
    $display("test_load_edge at cycle %0d", cycle_count);
    test_load_edge();
    $display("test_lane_reset at cycle %0d", cycle_count);
    test_lane_reset();
    test_status_reset_window();
    $display("test_apb_reset at cycle %0d", cycle_count);
    test_apb_reset();
    $display("test_held_access at cycle %0d", cycle_count);
    test_held_access();
    $display("test_staggered_reset at cycle %0d", cycle_count);
    test_staggered_reset();
    $display("test_random at cycle %0d", cycle_count);
    test_random(transfers);
    lane_latency = 7;
    $display("short lane at cycle %0d", cycle_count);
    test_load_edge();
    test_random(transfers / 4);
    apb_idle(100);

    // Every case of the specification must have been reached
    check(cov_commit_held > 0, "cover: COMMIT while in flight");
    check(cov_commit_merged > 0, "cover: COMMIT merged into the implicit commit");
    check(cov_shadow_on_load > 0, "cover: shadow write on the edge of a load");
    check(cov_commit_on_load > 0, "cover: COMMIT on the edge of a load");
    check(cov_commit_in_lane_reset > 0, "cover: COMMIT during lane reset");
    check(cov_implicit_load > 0, "cover: implicit commit");
    check(cov_w1c_event > 0, "cover: W1C against an event");
    check(cov_held_in_apb_reset > 0, "cover: access held through APB reset");
    check(cov_lane_err_after_release > 0, "cover: lane access right after rst_n rises");
    check(cov_dropped > 0, "cover: transfer dropped by presetn");
    check(cov_lane_event_blocked > 0, "cover: lane event during lane reset");
    check(cov_commit_done > 0, "cover: commit_done");
    check(cov_hist_read > 0, "cover: histogram read");
    check(cov_hist_clearing_err > 0, "cover: histogram read during the sweep");
    check(cov_hist_reset_err > 0, "cover: histogram read ended by lane reset");
    check(cov_cnt_snapshot_clear > 0, "cover: counter snapshot and clear together");
    $display("loads %0d, held %0d, merged %0d, shadow on load %0d, commit on load %0d, w1c %0d",
             cov_loads, cov_commit_held, cov_commit_merged, cov_shadow_on_load, cov_commit_on_load,
             cov_w1c_event);
    $display("%0d passed, %0d failed", passed, failed);
    if (failed != 0) $fatal(1, "hrx_csr_tb failed");
    $finish;
  end

endmodule
