`ifndef SYNTHESIS
task automatic backdoor_read(input logic [$clog2(DEPTH)-1:0] ram_row,
                             output logic [WIDTH-1:0] ram_word);
  ram_word = g_map.peek(ram_row);
endtask

task automatic backdoor_write(input logic [$clog2(DEPTH)-1:0] ram_row,
                              input logic [WIDTH-1:0] ram_word);
  g_map.poke(ram_row, ram_word);
endtask

task automatic backdoor_flip(input logic [$clog2(DEPTH)-1:0] ram_row, input int ram_bit);
  logic [WIDTH-1:0] ram_word;
  ram_word = g_map.peek(ram_row) ^ (WIDTH'(1) << ram_bit);
  g_map.poke(ram_row, ram_word);
endtask
`endif
