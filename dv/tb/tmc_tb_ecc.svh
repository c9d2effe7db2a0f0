// RS(10,8) code and burst layouts of the testbench
class tmc_tb_ecc;
  byte unsigned       exp_table    [512];
  int                 log_table    [256];
  bit           [7:0] poison_s1;
  bit           [7:0] poison_s2;
  bit                 poison_known;

  function new();
    int value = 1;
    for (int i = 0; i < 255; i++) begin
      exp_table[i]     = 8'(value);
      log_table[value] = i;
      value            = value << 1;
      if (value & 'h100) value = value ^ 'h11D;
    end
    for (int i = 255; i < 512; i++) exp_table[i] = exp_table[i-255];
    log_table[0] = -1;
    poison_known = 0;
  endfunction

  function byte unsigned mul(byte unsigned a, byte unsigned b);
    if (a == 0 || b == 0) return 0;
    return exp_table[log_table[a]+log_table[b]];
  endfunction

  function byte unsigned div(byte unsigned a, byte unsigned b);
    if (a == 0) return 0;
    return exp_table[(log_table[a]-log_table[b]+255)%255];
  endfunction

  function byte unsigned alpha_power(int n);
    return exp_table[((n%255)+255)%255];
  endfunction

  // Check symbols are the remainder of m(x) x^2 by g(x) = (x + a)(x + a^2) = x^2 + 6x + 8.
  function void encode(input byte unsigned message[8], output byte unsigned check[2]);
    byte unsigned high = 0;
    byte unsigned low = 0;
    for (int i = 0; i < 8; i++) begin
      byte unsigned feedback = message[i] ^ high;
      high = low ^ mul(feedback, 8'd6);
      low  = mul(feedback, 8'd8);
    end
    check[0] = high;
    check[1] = low;
  endfunction

  function void syndromes(input byte unsigned symbol[10], output byte unsigned s1,
                          output byte unsigned s2);
    s1 = 0;
    s2 = 0;
    for (int i = 0; i < 10; i++) begin
      s1 ^= mul(symbol[i], alpha_power(9 - i));
      s2 ^= mul(symbol[i], alpha_power(2 * (9 - i)));
    end
  endfunction

  // symbol i of codeword k in the burst, per device width
  function byte unsigned get_symbol(burst_t burst, bit x8, int k, int i);
    if (x8) return burst[2*k+(i&1)][8*(i>>1)+:8];
    return {burst[2*k+1][4*i+:4], burst[2*k][4*i+:4]};
  endfunction

  function void set_symbol(inout burst_t burst, input bit x8, input int k, input int i,
                           input byte unsigned value);
    if (x8) burst[2*k+(i&1)][8*(i>>1)+:8] = value;
    else begin
      burst[2*k][4*i+:4]   = value[3:0];
      burst[2*k+1][4*i+:4] = value[7:4];
    end
  endfunction

  function burst_t encode_line(line_data_t data, bit x8, bit ecc_en);
    burst_t burst = '0;
    for (int k = 0; k < NUM_CW; k++) begin
      byte unsigned message[8];
      byte unsigned check  [2];
      for (int i = 0; i < 8; i++) begin
        message[i] = data[8*(8*k+i)+:8];
        set_symbol(burst, x8, k, i, message[i]);
      end
      encode(message, check);
      if (!ecc_en) check = '{0, 0};
      set_symbol(burst, x8, k, 8, check[0]);
      set_symbol(burst, x8, k, 9, check[1]);
    end
    return burst;
  endfunction

  function line_data_t data_of(burst_t burst, bit x8);
    line_data_t data;
    for (int k = 0; k < NUM_CW; k++)
    for (int i = 0; i < 8; i++) data[8*(8*k+i)+:8] = get_symbol(burst, x8, k, i);
    return data;
  endfunction

  // check symbols as written, XOR the ones the data needs, per codeword
  function void check_difference(input burst_t burst, input bit x8,
                                 output byte unsigned difference[NUM_CW][2]);
    for (int k = 0; k < NUM_CW; k++) begin
      byte unsigned message[8];
      byte unsigned check  [2];
      for (int i = 0; i < 8; i++) message[i] = get_symbol(burst, x8, k, i);
      encode(message, check);
      difference[k][0] = check[0] ^ get_symbol(burst, x8, k, 8);
      difference[k][1] = check[1] ^ get_symbol(burst, x8, k, 9);
    end
  endfunction

  // Decode a burst like the controller must. Returns the result and the corrected data.
  function tb_ecc_result_e decode(input burst_t burst, input bit x8, output line_data_t data);
    int location                  [NUM_CW];
    bit failed = 0;
    bit corrected = 0;
    bit all_poison = poison_known;
    int device = -1;
    for (int k = 0; k < NUM_CW; k++) begin
      byte unsigned symbol[10];
      byte unsigned s1;
      byte unsigned s2;
      for (int i = 0; i < 10; i++) symbol[i] = get_symbol(burst, x8, k, i);
      syndromes(symbol, s1, s2);
      if (!(s1 == poison_s1 && s2 == poison_s2)) all_poison = 0;
      location[k] = -1;
      if (s1 == 0 && s2 == 0) continue;
      if (s1 == 0 || s2 == 0) begin
        failed = 1;
        continue;
      end
      begin
        int power = log_table[div(s2, s1)];
        int index = 9 - power;
        if (power > 9 || index < 0) begin
          failed = 1;
          continue;
        end
        location[k] = index;
        set_symbol(burst, x8, k, index, get_symbol(burst, x8, k, index) ^ div(mul(s1, s1), s2));
        corrected = 1;
      end
    end
    if (!x8) begin
      foreach (location[k]) begin
        if (location[k] < 0) continue;
        if (device < 0) device = location[k];
        else if (device != location[k]) failed = 1;
      end
    end
    data = data_of(burst, x8);
    if (all_poison) return ECC_RESULT_POISON;
    if (failed) return ECC_RESULT_UNCORRECTABLE;
    return corrected ? ECC_RESULT_CORRECTED : ECC_RESULT_CLEAN;
  endfunction

  // Outcome of a burst for coverage, with the device that a correction names
  function tb_ecc_result_e classify(input burst_t burst, input bit x8, output int device);
    line_data_t data;
    bit         poisoned = 1;
    device = -1;
    for (int k = 0; k < NUM_CW; k++) begin
      byte unsigned symbol[10];
      byte unsigned s1;
      byte unsigned s2;
      for (int i = 0; i < 10; i++) symbol[i] = get_symbol(burst, x8, k, i);
      syndromes(symbol, s1, s2);
      // poison pair of the Interface document, S1 0x0D and S2 0xF4 in every codeword
      if (s1 != 8'h0D || s2 != 8'hF4) poisoned = 0;
      if (device < 0 && s1 != 0 && s2 != 0 && log_table[div(s2, s1)] <= 9)
        device = x8 ? (9 - log_table[div(s2, s1)]) / 2 : 9 - log_table[div(s2, s1)];
    end
    if (poisoned) return ECC_RESULT_POISON;
    return decode(burst, x8, data);
  endfunction

  // Errors for injection: flip one device in every beat (x4 chipkill), one symbol (x8) or two
  // devices, which no mode can correct. In x8 mode the position is the symbol (0 to 9), so
  // device d is hit through symbols 2d and 2d+1.
  function burst_t device_error(bit x8, int position, int seed_codeword);
    burst_t error = '0;
    if (!x8) begin
      for (int beat = 0; beat < NUM_UI; beat++)
      error[beat][4*position+:4] = 4'($urandom_range(1, 15));
    end else set_symbol(error, 1, seed_codeword % NUM_CW, position, 8'($urandom_range(1, 255)));
    return error;
  endfunction

  function burst_t double_error(bit x8);
    burst_t error = '0;
    for (int k = 0; k < NUM_CW; k++) begin
      set_symbol(error, x8, k, 1, 8'($urandom_range(1, 255)));
      set_symbol(error, x8, k, 6, 8'($urandom_range(1, 255)));
    end
    return error;
  endfunction

  // Symbols 1 and 6 of every codeword with e6 = e1 * alpha^5, which gives S1 = 0 and S2 != 0,
  // so every codeword is uncorrectable whatever the magnitude.
  function burst_t pair_error(bit x8);
    burst_t error = '0;
    for (int k = 0; k < NUM_CW; k++) begin
      byte unsigned magnitude = 8'($urandom_range(1, 255));
      set_symbol(error, x8, k, 1, magnitude);
      set_symbol(error, x8, k, 6, mul(magnitude, alpha_power(5)));
    end
    return error;
  endfunction

  // the encoder against its own syndromes, and a single error against the locator
  function string self_test();
    for (int trial = 0; trial < 64; trial++) begin
      byte unsigned symbol                                 [10];
      byte unsigned message                                [ 8];
      byte unsigned check                                  [ 2];
      byte unsigned s1;
      byte unsigned s2;
      int           position = $urandom_range(0, 9);
      byte unsigned magnitude = 8'($urandom_range(1, 255));
      foreach (message[i]) message[i] = 8'($urandom);
      encode(message, check);
      foreach (message[i]) symbol[i] = message[i];
      symbol[8] = check[0];
      symbol[9] = check[1];
      syndromes(symbol, s1, s2);
      if (s1 != 0 || s2 != 0) return "encoded codeword has nonzero syndromes";
      symbol[position] ^= magnitude;
      syndromes(symbol, s1, s2);
      if (9 - log_table[div(s2, s1)] != position) return "single error located wrongly";
      if (div(mul(s1, s1), s2) != magnitude) return "single error magnitude wrong";
    end
    return "";
  endfunction
endclass
