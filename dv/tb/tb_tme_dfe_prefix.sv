// Unit testbench of the DFE prefix against a serial DFE at several word widths.
module tb_tme_dfe_prefix;

  localparam int WIDTH_COUNT = 4;
  localparam int STAGES = 3;
  localparam int ADC_W = 8;
  localparam int Y_W = ADC_W + 4;
  localparam int B_W = tme_pkg::B_W;
  localparam int BF = tme_pkg::BF;
  localparam int MAP_W = 8;
  localparam int RANDOM_WORDS = 3000;
  localparam int WATCHDOG_CYCLES = 200_000;
  localparam int Y_MAX = (1 << (Y_W - 1)) - 1;
  localparam int Y_MIN = -(1 << (Y_W - 1));
  localparam int TAP_MAX = (1 << (B_W - 1)) - 1;
  localparam int TAP_MIN = -(1 << (B_W - 1));

  function automatic int width_of(input int index);
    case (index)
      0: return 4;
      1: return 8;
      2: return 100;
      default: return 128;
    endcase
  endfunction

  logic clk = 1'b0;
  int   passed = 0;
  int   failed = 0;
  int   finished = 0;

  always #1 clk = ~clk;

  initial begin
    repeat (WATCHDOG_CYCLES) @(posedge clk);
    $fatal(1, "tb_tme_dfe_prefix: watchdog after %0d cycles, %0d of %0d widths done",
           WATCHDOG_CYCLES, finished, WIDTH_COUNT);
  end

  initial begin
    wait (finished == WIDTH_COUNT);
    $display("tb_tme_dfe_prefix: %0d passed, %0d failed", passed, failed);
    if (failed != 0) begin
      $fatal(1, "tb_tme_dfe_prefix: %0d words differ from the serial DFE", failed);
    end
    $finish;
  end

  // SERIAL REFERENCE
  typedef struct {
    bit pam4;
    int tap;
    int level[4];
    int threshold[3];
  } setting_t;

  function automatic int round_feedback(input int tap, input int level);
    return (tap * level + (1 << (BF - 1))) >>> BF;
  endfunction

  function automatic int slice(input setting_t setting, input int x);
    int decision;
    if (setting.pam4) begin
      decision = 0;
      for (int i = 0; i < 3; i++) begin
        if (x >= setting.threshold[i]) decision++;
      end
    end else begin
      decision = (x >= setting.threshold[1]) ? 3 : 0;
    end
    return decision;
  endfunction

  function automatic int serial_decision(input setting_t setting, input int y, input int previous);
    return slice(setting, y - round_feedback(setting.tap, setting.level[previous]));
  endfunction

  function automatic int clamp_y(input int value);
    if (value > Y_MAX) return Y_MAX;
    if (value < Y_MIN) return Y_MIN;
    return value;
  endfunction

  function automatic int random_in(input int low, input int high);
    return low + int'($urandom_range(high - low));
  endfunction

  function automatic setting_t random_setting(input bit extreme);
    setting_t setting;
    setting.pam4 = 1'($urandom_range(1));
    if (extreme) begin
      setting.tap = ($urandom_range(1) != 0) ? TAP_MIN : TAP_MAX;
      for (int h = 0; h < 4; h++) begin
        setting.level[h] = ($urandom_range(1) != 0) ? Y_MIN : Y_MAX;
      end
      for (int i = 0; i < 3; i++) begin
        setting.threshold[i] = random_in(Y_MIN, Y_MAX);
      end
    end else begin
      setting.tap = random_in(TAP_MIN, TAP_MAX);
      setting.level[0] = random_in(-480, -320);
      setting.level[1] = random_in(-160, -96);
      setting.level[2] = random_in(96, 160);
      setting.level[3] = random_in(320, 480);
      setting.threshold[0] = random_in(-320, -192);
      setting.threshold[1] = random_in(-48, 48);
      setting.threshold[2] = random_in(192, 320);
    end
    return setting;
  endfunction

  // WIDTHS UNDER TEST
  for (genvar g = 0; g < WIDTH_COUNT; g++) begin : g_width
    localparam int P = width_of(g);

    typedef logic [P-1:0][MAP_W-1:0] word_map_t;

    word_map_t map_in;
    word_map_t map_out;
    word_map_t expected         [$];
    int        errors_shown = 0;

    tme_dfe_prefix #(
        .P     (P),
        .STAGES(STAGES)
    ) u_dut (
        .clk    (clk),
        .map_in (map_in),
        .map_out(map_out)
    );

    // Entry h of symbol k is the decision of symbol k when the serial DFE
    // starts the word from decision h.
    function automatic void dfe_word(input setting_t setting, input int y[P],
                                     output word_map_t maps, output word_map_t prefix);
      for (int k = 0; k < P; k++) begin
        for (int h = 0; h < 4; h++) begin
          maps[k][2*h+:2] = 2'(serial_decision(setting, y[k], h));
        end
      end
      for (int h = 0; h < 4; h++) begin
        int previous;
        previous = h;
        for (int k = 0; k < P; k++) begin
          previous = serial_decision(setting, y[k], previous);
          prefix[k][2*h+:2] = 2'(previous);
        end
      end
    endfunction

    function automatic void map_word(input word_map_t maps, output word_map_t prefix);
      for (int h = 0; h < 4; h++) begin
        logic [1:0] state;
        state = 2'(h);
        for (int k = 0; k < P; k++) begin
          state = maps[k][2*state+:2];
          prefix[k][2*h+:2] = state;
        end
      end
    endfunction

    task automatic apply(input word_map_t maps, input word_map_t prefix);
      @(negedge clk);
      if (expected.size() == STAGES) begin
        check(expected.pop_front());
      end
      map_in = maps;
      expected.push_back(prefix);
    endtask

    task automatic check(input word_map_t prefix);
      if (map_out === prefix) begin
        passed++;
      end else begin
        failed++;
        if (errors_shown < 5) begin
          errors_shown++;
          $error("P=%0d: prefix %h, serial %h", P, map_out, prefix);
        end
      end
    endtask

    task automatic drain();
      while (expected.size() != 0) begin
        @(negedge clk);
        check(expected.pop_front());
      end
    endtask

    initial begin
      setting_t  setting;
      int        y       [P];
      word_map_t maps;
      word_map_t prefix;

      // DIRECTED: IDENTITY AND CONSTANT MAPS
      for (int k = 0; k < P; k++) maps[k] = 8'b11_10_01_00;
      map_word(maps, prefix);
      apply(maps, prefix);
      for (int c = 0; c < 4; c++) begin
        for (int k = 0; k < P; k++) maps[k] = {4{2'(c)}};
        map_word(maps, prefix);
        apply(maps, prefix);
      end

      // DIRECTED: ONE CONSTANT MAP AT EVERY POSITION OF AN IDENTITY WORD
      for (int position = 0; position < P; position++) begin
        for (int k = 0; k < P; k++) maps[k] = 8'b11_10_01_00;
        maps[position] = {4{2'(position % 4)}};
        map_word(maps, prefix);
        apply(maps, prefix);
      end

      // DIRECTED: SAMPLES ON THE EFFECTIVE THRESHOLDS
      for (int repeat_index = 0; repeat_index < 200; repeat_index++) begin
        setting = random_setting(repeat_index % 4 == 0);
        for (int k = 0; k < P; k++) begin
          int h;
          int i;
          h = random_in(0, 3);
          i = setting.pam4 ? random_in(0, 2) : 1;
          y[k] = clamp_y(setting.threshold[i] + round_feedback(setting.tap, setting.level[h]) -
                         random_in(0, 1));
        end
        dfe_word(setting, y, maps, prefix);
        apply(maps, prefix);
      end

      // DIRECTED: FULL SCALE
      for (int repeat_index = 0; repeat_index < 50; repeat_index++) begin
        setting = random_setting(1'b1);
        for (int k = 0; k < P; k++) y[k] = ($urandom_range(1) != 0) ? Y_MAX : Y_MIN;
        dfe_word(setting, y, maps, prefix);
        apply(maps, prefix);
      end

      // RANDOM: SYMBOLS NEAR THE LEVELS
      for (int word = 0; word < RANDOM_WORDS; word++) begin
        if (word % 16 == 0) setting = random_setting(1'b0);
        for (int k = 0; k < P; k++) begin
          y[k] = clamp_y(setting.level[setting.pam4?random_in(0, 3) : 3*random_in(0, 1)] +
                         random_in(-200, 200));
        end
        dfe_word(setting, y, maps, prefix);
        apply(maps, prefix);
      end

      // RANDOM: ARBITRARY MAPS
      for (int word = 0; word < RANDOM_WORDS; word++) begin
        for (int k = 0; k < P; k++) maps[k] = 8'($urandom());
        map_word(maps, prefix);
        apply(maps, prefix);
      end

      drain();
      finished++;
    end
  end

endmodule
