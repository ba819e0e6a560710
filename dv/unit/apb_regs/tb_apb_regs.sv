// =============================================================================
// tb_apb_regs.sv: APB register block against a register model
// =============================================================================

module tb_apb_regs;
  import zmb_pkg::*;

  localparam int N_MACROS = 3;
  localparam int SECTOR_BITS = 2;
  localparam int ROW_BITS = 3;
  localparam int COL_BITS = 2;

  localparam int RANDOM_TRANSFERS = 4000;
  localparam int WATCHDOG_CYCLES = 200000;

  // ---------------------------------------------------------------------------
  // Clock and DUT
  // ---------------------------------------------------------------------------
  logic clk = 1'b0;
  always #5 clk = ~clk;

  logic                           rst_n;
  logic                           psel;
  logic                           penable;
  logic                           pwrite;
  logic      [        11:0]       paddr;
  logic      [        31:0]       pwdata;
  logic      [         3:0]       pstrb;
  logic      [         2:0]       pprot;
  logic      [        31:0]       prdata;
  logic                           pready;
  logic                           pslverr;
  logic                           irq;
  logic                           wir_write;
  element_t                       wir_data;
  logic                           wir_refused;
  logic                           reg_write;
  logic                           reg_read;
  reg_addr_t                      reg_read_addr;
  reg_addr_t                      reg_addr;
  reg_data_t                      reg_wdata;
  reg_data_t                      reg_rdata;
  logic                           reg_refused;
  logic                           locked;
  logic                           finish;
  logic                           error;
  logic                           halted;
  macro_t                         macro;
  logic      [N_MACROS-1:0][63:0] spare_map;

  zmb_apb_regs #(
      .N_MACROS   (N_MACROS),
      .SECTOR_BITS(SECTOR_BITS),
      .ROW_BITS   (ROW_BITS),
      .COL_BITS   (COL_BITS)
  ) dut (
      .i_clk          (clk),
      .i_rst_n        (rst_n),
      .i_psel         (psel),
      .i_penable      (penable),
      .i_pwrite       (pwrite),
      .i_paddr        (paddr),
      .i_pwdata       (pwdata),
      .i_pstrb        (pstrb),
      .i_pprot        (pprot),
      .o_prdata       (prdata),
      .o_pready       (pready),
      .o_pslverr      (pslverr),
      .o_irq          (irq),
      .o_wir_write    (wir_write),
      .o_wir_data     (wir_data),
      .i_wir_refused  (wir_refused),
      .o_reg_write    (reg_write),
      .o_reg_read     (reg_read),
      .o_reg_read_addr(reg_read_addr),
      .o_reg_addr     (reg_addr),
      .o_reg_wdata    (reg_wdata),
      .i_reg_rdata    (reg_rdata),
      .i_reg_refused  (reg_refused),
      .i_locked       (locked),
      .i_finish       (finish),
      .i_error        (error),
      .i_halted       (halted),
      .i_macro        (macro),
      .o_spare_map    (spare_map)
  );

  // ---------------------------------------------------------------------------
  // Wrapper port model
  // ---------------------------------------------------------------------------
  // Read data carries a running count, so a missing or doubled read shows up.
  // Refusals follow the wrapper: configuration words while locked, and every
  // word but CONTROL that is not a configuration word.
  int        wrapper_reads;
  int        wrapper_writes;
  int        wir_loads;
  reg_addr_t last_write_addr;
  reg_data_t last_write_data;
  element_t  last_wir_data;

  function automatic reg_data_t wrapper_value(reg_addr_t addr, int count);
    return {count[15:0], 10'h2A5, addr};
  endfunction

  function automatic logic wrapper_refusal(reg_addr_t addr, logic is_locked);
    return (addr <= REG_MAX_PULSES) ? is_locked : (addr != REG_CONTROL);
  endfunction

  assign reg_refused = reg_write & wrapper_refusal(reg_addr, locked);
  assign wir_refused = wir_write & locked;

  always @(posedge clk) begin
    if (reg_read) begin
      reg_rdata     <= wrapper_value(reg_read_addr, wrapper_reads + 1);
      wrapper_reads <= wrapper_reads + 1;
    end
    if (reg_write) begin
      wrapper_writes  <= wrapper_writes + 1;
      last_write_addr <= reg_addr;
      last_write_data <= reg_wdata;
    end
    if (wir_write && !wir_refused) begin
      wir_loads     <= wir_loads + 1;
      last_wir_data <= wir_data;
    end
  end

  // ---------------------------------------------------------------------------
  // Register model
  // ---------------------------------------------------------------------------
  logic [31:0] model_stage;
  logic [ 2:0] model_irq_enable;
  logic [63:0] model_spare      [N_MACROS];
  logic        model_irq;
  int          errors;
  int          checks;

  // Lock level applied at the access phase of the next transfer, when set
  logic        lock_flip_pending;
  logic        lock_in_access;

  task automatic model_reset();
    model_stage      = '0;
    model_irq_enable = '0;
    for (int m = 0; m < N_MACROS; m++) model_spare[m] = '0;
  endtask

  function automatic logic [31:0] info_value();
    logic [31:0] value;
    value        = '0;
    value[2:0]   = 3'(N_MACROS);
    value[11:8]  = 4'(SECTOR_BITS);
    value[15:12] = 4'(ROW_BITS);
    value[19:16] = 4'(COL_BITS);
    value[31:24] = 8'd1;
    return value;
  endfunction

  task automatic fail(string what);
    errors++;
    $display("ERROR at %0t: %s", $time, what);
  endtask

  task automatic expect_value(string what, logic [63:0] seen, logic [63:0] expected);
    checks++;
    if (seen !== expected) begin
      fail($sformatf("%s: seen 0x%0h, expected 0x%0h", what, seen, expected));
    end
  endtask

  // ---------------------------------------------------------------------------
  // Continuous checks: spare map outputs and interrupt
  // ---------------------------------------------------------------------------
  // Sampled late in the cycle, after every stimulus change of that cycle
  always begin
    @(negedge clk);
    #3;
    expect_value("PREADY", 64'(pready), 64'd1);
    expect_value("IRQ", 64'(irq), 64'(model_irq));
    for (int m = 0; m < N_MACROS; m++) begin
      expect_value($sformatf("spare map output %0d", m), spare_map[m], model_spare[m]);
    end
    model_irq = rst_n && |(model_irq_enable &{halted, error, finish});
  end

  // ---------------------------------------------------------------------------
  // One APB transfer
  // ---------------------------------------------------------------------------
  // Inputs change at the falling edge, outputs are checked just before the
  // rising edge that ends the phase, and the task returns one step after that
  // edge so that callers never race the flops. The reset levels apply to the
  // setup and the access cycle. A setup phase in reset refuses the transfer,
  // and the lock seen in the access phase decides a refusal.
  task automatic transfer(input logic write, input logic [11:0] address, input logic [31:0] data,
                          input logic [3:0] strobe, input logic reset_in_setup,
                          input logic reset_in_access, input logic back_to_back);
    logic [ 6:0] word;
    logic        page_zero;
    logic        is_wrapper;
    logic        is_spare;
    int          spare_index;
    logic        spare_high;
    logic [31:0] expected_rdata;
    logic        expected_error;
    logic        expected_reg_write;
    logic        expected_wir_write;
    int          reads_before;

    word        = address[8:2];
    page_zero   = address[11:9] == 3'd0;
    is_wrapper  = page_zero && word <= 7'h2F;
    spare_index = (int'(word) - 'h38) / 2;
    spare_high  = word[0];
    is_spare    = page_zero && word >= 7'h38 && word <= 7'h3F && spare_index < N_MACROS;

    if (!back_to_back) idle(1);

    // Setup phase
    @(negedge clk);
    rst_n   = ~reset_in_setup;
    psel    = 1'b1;
    penable = 1'b0;
    pwrite  = write;
    paddr   = address;
    pwdata  = data;
    pstrb   = strobe;
    pprot   = 3'($urandom);
    #4;
    reads_before = wrapper_reads;
    expect_value("setup read pulse", 64'(reg_read), 64'(!write && is_wrapper && !reset_in_setup));
    expect_value("setup write pulse", 64'(reg_write), 64'd0);
    expect_value("setup WIR write", 64'(wir_write), 64'd0);
    if (reg_read) expect_value("setup read address", 64'(reg_read_addr), 64'(word));
    @(posedge clk);
    if (reset_in_setup) model_reset();

    // Access phase
    @(negedge clk);
    rst_n   = ~reset_in_access;
    penable = 1'b1;
    if (lock_flip_pending) begin
      locked            = lock_in_access;
      lock_flip_pending = 1'b0;
    end
    #4;

    expected_rdata = '0;
    if (!write) begin
      if (is_wrapper) expected_rdata = wrapper_value(reg_addr_t'(word), reads_before + 1);
      else if (page_zero && word == 7'h30) expected_rdata = model_stage;
      else if (page_zero && word == 7'h32) expected_rdata = 32'(model_irq_enable);
      else if (page_zero && word == 7'h33) expected_rdata = info_value();
      else if (is_spare)
        expected_rdata = spare_high ? model_spare[spare_index][63:32]
                                                     : model_spare[spare_index][31:0];
    end

    expected_reg_write = write && !reset_in_setup && !reset_in_access && strobe == 4'hF
                      && is_wrapper;
    expected_wir_write = write && !reset_in_setup && !reset_in_access && strobe == 4'hF
                      && page_zero && word == 7'h31 && data[0];

    if (reset_in_setup || reset_in_access) expected_error = 1'b1;
    else if (!write) expected_error = 1'b0;
    else if (strobe != 4'hF) expected_error = 1'b1;
    else if (is_wrapper) expected_error = wrapper_refusal(reg_addr_t'(word), locked);
    else if (page_zero && word == 7'h31) expected_error = data[0] && locked;
    else if (page_zero && (word == 7'h30 || word == 7'h32)) expected_error = 1'b0;
    else if (is_spare) expected_error = locked && int'(macro) == spare_index;
    else expected_error = 1'b1;

    expect_value($sformatf("PSLVERR word 0x%0h write %0d", word, write), 64'(pslverr),
                 64'(expected_error));
    expect_value("access read pulse", 64'(reg_read), 64'd0);
    expect_value("access write pulse", 64'(reg_write), 64'(expected_reg_write));
    expect_value("access WIR write", 64'(wir_write), 64'(expected_wir_write));
    if (!write && !reset_in_setup && !reset_in_access) begin
      expect_value($sformatf("PRDATA word 0x%0h page %0d", word, address[11:9]), prdata,
                   expected_rdata);
    end
    if (expected_reg_write) begin
      expect_value("write address", 64'(reg_addr), 64'(word));
      expect_value("write data", 64'(reg_wdata), 64'(data));
    end
    if (expected_wir_write) begin
      expect_value("WIR data", 64'(wir_data), 64'(model_stage));
    end
    @(posedge clk);

    // Model update at the end of the access phase
    if (reset_in_access) begin
      model_reset();
    end else if (write && !expected_error) begin
      if (page_zero && word == 7'h30) model_stage = data;
      if (page_zero && word == 7'h32) model_irq_enable = data[2:0];
      if (is_spare) begin
        if (spare_high) model_spare[spare_index][63:32] = data;
        else model_spare[spare_index][31:0] = data;
      end
    end
    #1;
  endtask

  task automatic idle(int cycles);
    repeat (cycles) begin
      @(negedge clk);
      psel    = 1'b0;
      penable = 1'b0;
      pwrite  = $urandom_range(1);
      paddr   = 12'($urandom);
    end
  endtask

  task automatic write_word(logic [6:0] word, logic [31:0] data);
    transfer(1'b1, {3'd0, word, 2'd0}, data, 4'hF, 1'b0, 1'b0, 1'b0);
  endtask

  task automatic read_word(logic [6:0] word);
    transfer(1'b0, {3'd0, word, 2'd0}, '0, 4'h0, 1'b0, 1'b0, 1'b0);
  endtask

  task automatic apply_reset(int cycles);
    @(negedge clk);
    psel    = 1'b0;
    penable = 1'b0;
    rst_n   = 1'b0;
    repeat (cycles) @(posedge clk);
    model_reset();
    @(negedge clk);
    rst_n = 1'b1;
    #1;
  endtask

  // ---------------------------------------------------------------------------
  // Random address choice
  // ---------------------------------------------------------------------------
  function automatic logic [11:0] random_address();
    logic [6:0] word;
    logic [2:0] page;
    page = 3'd0;
    case ($urandom_range(
        9
    ))
      0, 1, 2: word = 7'($urandom_range('h2F));
      3, 4:    word = 7'($urandom_range('h30, 'h33));
      5, 6:    word = 7'($urandom_range('h38, 'h3F));
      7:       word = 7'($urandom_range('h34, 'h37));
      8:       word = 7'($urandom_range('h40, 'h7F));
      default: begin
        word = 7'($urandom);
        page = 3'($urandom_range(1, 7));
      end
    endcase
    return {page, word, 2'($urandom)};
  endfunction

  // ---------------------------------------------------------------------------
  // Directed cases, then random traffic
  // ---------------------------------------------------------------------------
  initial begin : watchdog
    repeat (WATCHDOG_CYCLES) @(posedge clk);
    $display("TEST FAILED: watchdog");
    $fatal(1, "TEST FAILED: watchdog");
  end

  initial begin : stimulus
    logic [31:0] value;
    errors         = 0;
    checks         = 0;
    wrapper_reads  = 0;
    wrapper_writes = 0;
    wir_loads      = 0;
    lock_flip_pending = 1'b0;
    lock_in_access = 1'b0;
    locked         = 1'b0;
    finish         = 1'b0;
    error          = 1'b0;
    halted         = 1'b0;
    macro          = '0;
    rst_n          = 1'b0;
    psel           = 1'b0;
    penable        = 1'b0;
    pwrite         = 1'b0;
    paddr          = '0;
    pwdata         = '0;
    pstrb          = '0;
    pprot          = '0;
    model_reset();
    model_irq = 1'b0;
    apply_reset(3);

    // Reset values and INFO
    read_word(7'h30);
    read_word(7'h32);
    read_word(7'h33);
    for (int w = 'h38; w <= 'h3F; w++) read_word(7'(w));

    // Wrapper reads and writes, refused and accepted
    for (int w = 0; w <= 'h2F; w++) read_word(7'(w));
    write_word(7'h01, 32'h0000_0003);
    expect_value("wrapper write count", 64'(wrapper_writes), 64'd1);
    locked = 1'b1;
    write_word(7'h02, 32'h0000_0001);
    write_word(7'h10, 32'h0000_0004);
    locked = 1'b0;
    write_word(7'h11, 32'h0000_0001);
    write_word(7'h2F, 32'h0000_0001);
    expect_value("wrapper writes with refusals", 64'(wrapper_writes), 64'd5);

    // Strobes other than all ones never reach a register
    transfer(1'b1, 12'h004, 32'h5, 4'h7, 1'b0, 1'b0, 1'b0);
    transfer(1'b1, {3'd0, 7'h30, 2'd0}, 32'hFFFF_FFFF, 4'h0, 1'b0, 1'b0, 1'b0);
    expect_value("wrapper writes after strobe errors", 64'(wrapper_writes), 64'd5);

    // Staging and NEW_COMMAND
    write_word(7'h30, 32'h1234_5679);
    read_word(7'h30);
    write_word(7'h31, 32'h0000_0001);
    expect_value("WIR loads", 64'(wir_loads), 64'd1);
    expect_value("WIR payload", 64'(last_wir_data), 64'h1234_5679);
    write_word(7'h31, 32'h0000_0000);
    expect_value("WIR loads after a zero command", 64'(wir_loads), 64'd1);
    read_word(7'h31);

    // Locked: staging stays writable, NEW_COMMAND and the locked macro's map refuse
    locked = 1'b1;
    macro  = 2'd1;
    write_word(7'h30, 32'hCAFE_0001);
    write_word(7'h31, 32'h0000_0001);
    expect_value("WIR loads while locked", 64'(wir_loads), 64'd1);
    write_word(7'h3A, 32'hAAAA_5555);
    write_word(7'h3B, 32'h5555_AAAA);
    write_word(7'h38, 32'h0000_00F0);
    write_word(7'h3D, 32'h8000_0001);
    for (int w = 'h38; w <= 'h3F; w++) read_word(7'(w));
    locked = 1'b0;
    write_word(7'h3A, 32'hAAAA_5555);
    read_word(7'h3A);

    // Read-only and unmapped writes
    write_word(7'h33, 32'hFFFF_FFFF);
    write_word(7'h34, 32'h1);
    write_word(7'h3E, 32'h1);
    write_word(7'h40, 32'h1);
    transfer(1'b1, 12'hE00, 32'h1, 4'hF, 1'b0, 1'b0, 1'b0);
    transfer(1'b0, 12'h200, 32'h0, 4'h0, 1'b0, 1'b0, 1'b0);
    read_word(7'h7F);

    // Interrupt enables against driven status
    write_word(7'h32, 32'hFFFF_FFFA);
    read_word(7'h32);
    finish = 1'b1;
    idle(3);
    error = 1'b1;
    idle(3);
    finish = 1'b0;
    halted = 1'b1;
    idle(3);
    write_word(7'h32, 32'h0000_0007);
    idle(2);
    {finish, error, halted} = '0;
    idle(2);

    // Access phase in reset, setup in the last reset cycle, first cycle after reset
    transfer(1'b1, {3'd0, 7'h30, 2'd0}, 32'h0BAD_0BAD, 4'hF, 1'b0, 1'b1, 1'b0);
    transfer(1'b0, {3'd0, 7'h30, 2'd0}, 32'h0, 4'h0, 1'b1, 1'b1, 1'b0);
    transfer(1'b1, {3'd0, 7'h30, 2'd0}, 32'h600D_600D, 4'hF, 1'b1, 1'b0, 1'b1);
    read_word(7'h30);
    transfer(1'b0, {3'd0, 7'h33, 2'd0}, 32'h0, 4'h0, 1'b1, 1'b0, 1'b0);
    transfer(1'b0, {3'd0, 7'h05, 2'd0}, 32'h0, 4'h0, 1'b1, 1'b0, 1'b0);
    write_word(7'h32, 32'h0000_0001);
    transfer(1'b1, {3'd0, 7'h39, 2'd0}, 32'h0000_1111, 4'hF, 1'b0, 1'b1, 1'b0);
    transfer(1'b1, {3'd0, 7'h02, 2'd0}, 32'h0000_0001, 4'hF, 1'b0, 1'b1, 1'b0);
    apply_reset(1);
    write_word(7'h39, 32'h0000_2222);
    read_word(7'h39);
    transfer(1'b0, {3'd0, 7'h39, 2'd0}, 32'h0, 4'h0, 1'b0, 1'b1, 1'b0);
    transfer(1'b1, {3'd0, 7'h30, 2'd0}, 32'h1357_9BDF, 4'hF, 1'b0, 1'b0, 1'b1);
    read_word(7'h30);
    transfer(1'b1, {3'd0, 7'h32, 2'd0}, 32'h0000_0002, 4'hF, 1'b0, 1'b1, 1'b0);
    transfer(1'b0, {3'd0, 7'h07, 2'd0}, 32'h0, 4'h0, 1'b0, 1'b0, 1'b1);
    read_word(7'h32);

    // Setup phase in a one-cycle reset, access phase after it: every kind of
    // write is refused without effect, and a wrapper read is never issued
    write_word(7'h30, 32'h0000_00A5);
    write_word(7'h32, 32'h0000_0005);
    write_word(7'h38, 32'h0000_0F0F);
    transfer(1'b1, {3'd0, 7'h38, 2'd0}, 32'h1111_1111, 4'hF, 1'b1, 1'b0, 1'b0);
    transfer(1'b1, {3'd0, 7'h30, 2'd0}, 32'h2222_2222, 4'hF, 1'b1, 1'b0, 1'b0);
    transfer(1'b1, {3'd0, 7'h32, 2'd0}, 32'h0000_0007, 4'hF, 1'b1, 1'b0, 1'b0);
    value = 32'(wrapper_writes);
    transfer(1'b1, {3'd0, 7'h01, 2'd0}, 32'h0000_0002, 4'hF, 1'b1, 1'b0, 1'b0);
    transfer(1'b1, {3'd0, 7'h10, 2'd0}, 32'h0000_0002, 4'hF, 1'b1, 1'b0, 1'b0);
    expect_value("wrapper writes after setup in reset", 64'(wrapper_writes), 64'(value));
    write_word(7'h30, 32'h0000_0777);
    value = 32'(wir_loads);
    transfer(1'b1, {3'd0, 7'h31, 2'd0}, 32'h0000_0001, 4'hF, 1'b1, 1'b0, 1'b0);
    expect_value("WIR loads after setup in reset", 64'(wir_loads), 64'(value));
    value = 32'(wrapper_reads);
    transfer(1'b0, {3'd0, 7'h11, 2'd0}, 32'h0, 4'h0, 1'b1, 1'b0, 1'b0);
    transfer(1'b0, {3'd0, 7'h12, 2'd0}, 32'h0, 4'h0, 1'b1, 1'b0, 1'b1);
    expect_value("wrapper reads after setup in reset", 64'(wrapper_reads), 64'(value));
    read_word(7'h30);
    read_word(7'h32);
    read_word(7'h38);

    // Access phase in reset: NEW_COMMAND and a configuration write do nothing
    write_word(7'h30, 32'h0000_0123);
    value = 32'(wir_loads);
    transfer(1'b1, {3'd0, 7'h31, 2'd0}, 32'h0000_0001, 4'hF, 1'b0, 1'b1, 1'b0);
    expect_value("WIR loads after access in reset", 64'(wir_loads), 64'(value));
    value = 32'(wrapper_writes);
    transfer(1'b1, {3'd0, 7'h00, 2'd0}, 32'h0000_0040, 4'hF, 1'b0, 1'b1, 1'b0);
    expect_value("wrapper writes after access in reset", 64'(wrapper_writes), 64'(value));
    transfer(1'b1, {3'd0, 7'h3A, 2'd0}, 32'h0000_3333, 4'hF, 1'b0, 1'b1, 1'b1);
    read_word(7'h3A);
    read_word(7'h30);

    // Lock changing between the setup and the access phase: the lock of the
    // access phase decides, PSLVERR and the effect agree, and the refused
    // flag agrees with them for configuration writes and NEW_COMMAND only
    macro = 2'd0;
    write_word(7'h30, 32'h0000_0F00);
    for (int unlock = 0; unlock < 2; unlock++) begin
      for (int w = 0; w < 4; w++) begin
        logic [6:0] target;
        target = (w == 0) ? 7'h01 : (w == 1) ? 7'h31 : (w == 2) ? 7'h38 : 7'h39;
        locked            = unlock[0];
        lock_in_access    = ~unlock[0];
        lock_flip_pending = 1'b1;
        value             = 32'(wir_loads);
        write_word(target, 32'(2 * w + 1));
        if (target == 7'h31) begin
          expect_value("WIR loads with the lock changed in the access phase", 64'(wir_loads),
                       64'(value + 32'(!lock_in_access)));
        end
      end
    end
    locked = 1'b0;
    for (int w = 'h38; w <= 'h39; w++) read_word(7'(w));

    // Random traffic with lock, refusals, status and resets in mid-transfer
    for (int n = 0; n < RANDOM_TRANSFERS; n++) begin
      logic       write;
      logic [3:0] strobe;
      logic       reset_setup;
      logic       reset_access;
      write          = $urandom_range(1);
      strobe         = ($urandom_range(9) == 0) ? 4'($urandom) : 4'hF;
      reset_setup    = $urandom_range(60) == 0;
      reset_access   = $urandom_range(60) == 0;
      if ($urandom_range(7) == 0) locked = ~locked;
      if ($urandom_range(9) == 0) begin
        lock_in_access    = ~locked;
        lock_flip_pending = 1'b1;
      end
      if ($urandom_range(7) == 0) macro = 2'($urandom);
      {finish, error, halted} = 3'($urandom);
      value = $urandom;
      if ($urandom_range(3) == 0) value[31:3] = '0;
      transfer(write, random_address(), value, write ? strobe : 4'h0, reset_setup, reset_access,
               $urandom_range(2) == 0);
      if ($urandom_range(2) == 0) idle($urandom_range(1, 3));
    end

    idle(2);
    $display("%0d checks, %0d errors", checks, errors);
    if (errors != 0) begin
      $display("TEST FAILED: %0d mismatches", errors);
      $fatal(1, "TEST FAILED: %0d mismatches", errors);
    end
    $display("TEST PASSED (%0d checks)", checks);
    $finish;
  end

endmodule
