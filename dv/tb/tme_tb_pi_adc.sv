module tme_tb_pi_adc #(
    parameter int P        = 100,
    parameter int SPS      = 1,
    parameter int ADC_W    = 8,
    parameter int PI_DELAY = 4
) (
    input  logic                   clk,
    input  logic                   rst_n,
    input  logic [            6:0] pi_code,
    input  logic                   drop,          // no adc_valid for the next word
    output logic [P*SPS*ADC_W-1:0] adc_data,
    output logic                   adc_valid,
    output logic [        2*P-1:0] tx_symbols,    // symbol k in bits [2k +: 2]
    output real                    offset,        // UI from the eye centre, first symbol of the word
    output longint                 first_symbol,  // unwrapped record index of that symbol
    output longint                 word,          // words made before this one, gaps and reset included
    output longint                 slew_errors
);

  import "DPI-C" function longint tme_pi_adc_open(input string path, input int p, input int sps,
                                                  input int adc_w, input int pi_delay);
  import "DPI-C" function real tme_pi_adc_header(input string key);
  import "DPI-C" function void tme_pi_adc_set_offset_ppm(input real ppm);
  import "DPI-C" function void tme_pi_adc_set_jitter(input real amplitude, input real frequency,
                                                     input real phase);
  import "DPI-C" function void tme_pi_adc_set_start_phase(input real phase);
  import "DPI-C" function void tme_pi_adc_set_initial_code(input int code);
  import "DPI-C" function int tme_pi_adc_word(input int code, input int rst_n, output int samples[256],
                                              output int symbols[128], output real offset,
                                              output longint first_symbol);
  import "DPI-C" function longint tme_pi_adc_words();
  import "DPI-C" function longint tme_pi_adc_slew_errors();
  import "DPI-C" function longint tme_pi_adc_theta();

  localparam real CLOCK_HZ = 531.25e6;

  bit playing = 1'b0;
  int samples[256];
  int symbols[128];
  real word_offset;
  longint word_first;

  // SETUP
  // Opening a record restarts the model with every setting at its default.
  function automatic longint open(string path);
    longint count = tme_pi_adc_open(path, P, SPS, ADC_W, PI_DELAY);
    if (count <= 0) $fatal(1, "interpolator model: cannot play %s", path);
    playing = 1'b1;
    return count;
  endfunction

  function automatic real header(string key);
    return tme_pi_adc_header(key);
  endfunction

  function automatic void set_offset_ppm(real ppm);
    tme_pi_adc_set_offset_ppm(ppm);
  endfunction

  // amplitude in UI, frequency in cycles^-1, phase in radians
  function automatic void set_jitter(real amplitude, real frequency, real phase = 0.0);
    tme_pi_adc_set_jitter(amplitude, frequency, phase);
  endfunction

  function automatic void set_jitter_hz(real amplitude, real hz, real phase = 0.0);
    tme_pi_adc_set_jitter(amplitude, hz / CLOCK_HZ, phase);
  endfunction

  function automatic void set_start_phase(real phase);
    tme_pi_adc_set_start_phase(phase);
  endfunction

  function automatic void set_initial_code(int code);
    tme_pi_adc_set_initial_code(code);
  endfunction

  function automatic longint theta();
    return tme_pi_adc_theta();
  endfunction

  // WORDS
  always @(posedge clk) begin
    if (!playing) begin
      adc_valid <= 1'b0;
    end else begin
      int status;
      if (rst_n === 1'b1 && $isunknown(pi_code)) $error("pi_code unknown outside reset");
      status = tme_pi_adc_word(int'(pi_code), int'(rst_n === 1'b1), samples, symbols, word_offset,
                               word_first);
      if (status < 0) $fatal(1, "interpolator model: no record");
      if (status > 0)
        $error("pi_code %0d breaks the slew limit of %0d steps, word %0d", pi_code, 4,
               tme_pi_adc_words() - 1);
      for (int i = 0; i < P * SPS; i++) adc_data[i*ADC_W+:ADC_W] <= samples[i][ADC_W-1:0];
      for (int k = 0; k < P; k++) tx_symbols[2*k+:2] <= symbols[k][1:0];
      adc_valid <= !drop;
      offset <= word_offset;
      first_symbol <= word_first;
      word <= tme_pi_adc_words() - 1;
      slew_errors <= tme_pi_adc_slew_errors();
    end
  end

endmodule
