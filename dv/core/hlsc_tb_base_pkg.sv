package hlsc_tb_base_pkg;

  // TEST MEMORY MAP
  localparam logic [31:0] IMAGE_BASE  = 32'h0000_0000;  // program image, fetched outside the bus
  localparam logic [31:0] IMAGE_BYTES = 32'h0001_0000;
  localparam logic [31:0] RAM_BASE    = 32'h8000_0000;
  localparam logic [31:0] RAM_BYTES   = 32'h0001_0000;
  localparam logic [31:0] DEV_BASE    = 32'h4000_0000;
  localparam logic [31:0] DEV_BYTES   = 32'h0000_1000;
  localparam logic [31:0] DEV_FIFO    = DEV_BASE + 32'h000;  // a read pops
  localparam logic [31:0] DEV_STATUS  = DEV_BASE + 32'h100;  // read to clear
  localparam logic [31:0] DEV_CMD     = DEV_BASE + 32'h200;  // command register
  localparam logic [31:0] ERR_BASE    = 32'h5000_0000;
  localparam logic [31:0] ERR_BYTES   = 32'h0000_1000;      // every access answered SLVERR

  localparam int unsigned IMAGE_WORDS = IMAGE_BYTES / 4;

  // ERRORS
  // Every check reports through tb_error, so that a test can tell at its end
  // whether anything failed.
  int unsigned error_count = 0;

  function automatic void tb_error(string text);
    error_count++;
    $error("%s", text);
  endfunction

  function automatic bit in_window(logic [31:0] addr, logic [31:0] base, logic [31:0] bytes);
    return (addr - base) < bytes;
  endfunction

  // RANDOM NUMBERS
  // A generator of our own keeps every stream independent of the simulator and
  // of its process scheduling.
  class hlsc_tb_rng;
    local bit [63:0] state;

    function new(int unsigned seed = 1);
      reseed(seed);
    endfunction

    function void reseed(int unsigned seed);
      state = {32'd0, seed} ^ 64'h9E37_79B9_7F4A_7C15;
      if (state == '0) state = 64'h2545_F491_4F6C_DD1D;
      void'(next());
    endfunction

    function bit [31:0] next();
      bit [63:0] mixed;
      state = state ^ (state >> 12);
      state = state ^ (state << 25);
      state = state ^ (state >> 27);
      mixed = state * 64'h2545_F491_4F6C_DD1D;
      return mixed[63:32];
    endfunction

    // 0 .. bound-1, 0 when bound is 0
    function int unsigned below(int unsigned bound);
      if (bound == 0) return 0;
      return next() % bound;
    endfunction

    function int unsigned range(int unsigned low, int unsigned high);
      if (high <= low) return low;
      return low + below(high - low + 1);
    endfunction

    function bit chance(int unsigned percent);
      return below(100) < percent;
    endfunction

    // Index drawn with the given weights, 0 when all are 0
    function int unsigned pick(int unsigned weights[]);
      int unsigned total;
      int unsigned draw;
      total = 0;
      foreach (weights[i]) total += weights[i];
      if (total == 0) return 0;
      draw = below(total);
      foreach (weights[i]) begin
        if (draw < weights[i]) return i;
        draw -= weights[i];
      end
      return 0;
    endfunction
  endclass

  // PROGRAM IMAGE
  // Both core models fetch from this one image. Empty words read as zero, which
  // is an illegal instruction.
  logic [31:0] image_words[IMAGE_WORDS];

  function automatic void image_clear();
    foreach (image_words[i]) image_words[i] = '0;
  endfunction

  function automatic void image_write(logic [31:0] addr, logic [31:0] word);
    if (!in_window(addr, IMAGE_BASE, IMAGE_BYTES) || addr[1:0] != 2'b00) begin
      $error("image write outside the image at %h", addr);
      return;
    end
    image_words[(addr - IMAGE_BASE) >> 2] = word;
  endfunction

  function automatic bit image_fetch(logic [31:0] addr, output logic [31:0] word);
    word = '0;
    if (!in_window(addr, IMAGE_BASE, IMAGE_BYTES)) return 0;
    word = image_words[(addr - IMAGE_BASE) >> 2];
    return 1;
  endfunction

endpackage
