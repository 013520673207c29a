// Random traffic and backdoor accesses on one jnp_ram_1r1w, checked against a model.
module jnp_ram_1r1w_bench #(
    parameter int WIDTH  = 16,
    parameter int DEPTH  = 64,
    parameter int MACRO  = -1,    // expected macro index, -1 for flops
    parameter int TILES  = 0,
    parameter int CYCLES = 20000
) (
    input  logic clk,
    output logic done,
    output int   errors,
    output int   reads
);

  localparam int ADDR_W = $clog2(DEPTH);

  logic              we;
  logic [ADDR_W-1:0] waddr;
  logic [ WIDTH-1:0] wdata;
  logic              re;
  logic [ADDR_W-1:0] raddr;
  logic [ WIDTH-1:0] rdata;

  jnp_ram_1r1w #(
      .WIDTH(WIDTH),
      .DEPTH(DEPTH)
  ) u_dut (
      .clk  (clk),
      .we   (we),
      .waddr(waddr),
      .wdata(wdata),
      .re   (re),
      .raddr(raddr),
      .rdata(rdata)
  );

  // MAPPING
  if (MACRO >= 0) begin : g_expect
    initial begin
      if (u_dut.g_map.MACRO != MACRO || u_dut.g_map.TILES != TILES) begin
        errors++;
        $error("%0dx%0d: macro %0d in %0d tiles, expected %0d in %0d", DEPTH, WIDTH,
               u_dut.g_map.MACRO, u_dut.g_map.TILES, MACRO, TILES);
      end
    end
  end

  // Draw into a padded word and truncate. A part-select past the top of the word leaves stray
  // bits above WIDTH in Verilator.
  function automatic logic [WIDTH-1:0] random_word();
    logic [WIDTH+31:0] value;
    for (int i = 0; i < WIDTH; i += 32) value[i+:32] = $urandom();
    return value[WIDTH-1:0];
  endfunction

  function automatic logic [ADDR_W-1:0] random_addr();
    if ($urandom_range(3) == 0) return ADDR_W'($urandom_range(3));
    return ADDR_W'($urandom_range(DEPTH - 1));
  endfunction

  task automatic fail(input string what);
    errors++;
    if (errors <= 10) $error("1r1w %0dx%0d at %0t: %s", DEPTH, WIDTH, $time, what);
  endtask

  // TRAFFIC AND MODEL
  initial begin
    logic [WIDTH-1:0] model      [int];
    logic [WIDTH-1:0] expected;
    logic             known;
    logic [WIDTH-1:0] word;
    int               row;
    int               bit_index;
    int               collisions;

    done = 1'b0;
    we = 1'b0;
    re = 1'b0;
    waddr = '0;
    raddr = '0;
    wdata = '0;
    known = 1'b0;
    reads = 0;
    collisions = 0;

    for (int cycle = 0; cycle < CYCLES; cycle++) begin
      @(negedge clk);

      if (known && rdata !== expected) fail($sformatf("rdata %h, expected %h", rdata, expected));

      // Backdoor now and then
      case ($urandom_range(
          31
      ))
        0: begin
          row  = random_addr();
          word = random_word();
          u_dut.backdoor_write(row, word);
          model[row] = word;
        end
        1: begin
          row = random_addr();
          u_dut.backdoor_read(row, word);
          if (model.exists(row) && word !== model[row]) begin
            fail($sformatf("backdoor read of %0d gave %h, expected %h", row, word, model[row]));
          end
        end
        2: begin
          row = random_addr();
          bit_index = $urandom_range(WIDTH - 1);
          u_dut.backdoor_flip(row, bit_index);
          if (model.exists(row)) model[row][bit_index] = ~model[row][bit_index];
        end
        default: ;
      endcase

      // Both ports; a read of the row written in the same cycle sees the old word
      we = $urandom_range(2) != 0;
      waddr = random_addr();
      wdata = random_word();
      re = $urandom_range(2) != 0;
      raddr = random_addr();
      if (re) begin
        known = model.exists(raddr);
        if (known) expected = model[raddr];
        reads++;
        if (we && raddr == waddr) collisions++;
      end
      if (we) model[waddr] = wdata;
    end

    if (collisions < 100) fail($sformatf("only %0d same-row reads and writes", collisions));
    done = 1'b1;
  end

endmodule
