// One RAM shape run twice on the same random stimulus: the behavioural wrapper
// and the wrapper on the register-file macros, compared on every cycle

`timescale 1ns / 1ps

module tb_sl_ram_pair #(
    parameter int DEPTH  = 64,
    parameter int ADDR_W = 6,
    parameter int DATA_W = 256,
    parameter int BYTE_W = 8
) (
    input  logic clk,
    input  logic start,
    input  int   cycles,
    output logic done,
    output int   checks,
    output int   errors
);

  localparam int LANES = DATA_W / BYTE_W;
  localparam int MAX_ERRORS_SHOWN = 10;

  logic              wr_en;
  logic [ADDR_W-1:0] wr_addr;
  logic [DATA_W-1:0] wr_data;
  logic [ LANES-1:0] wr_be;
  logic              rd_en;
  logic [ADDR_W-1:0] rd_addr;
  logic [DATA_W-1:0] behav_rd_data;
  logic [DATA_W-1:0] macro_rd_data;

  // Both builds of the wrapper; the configuration picks the library of each
  sl_ram_1r1w #(
      .DEPTH (DEPTH),
      .ADDR_W(ADDR_W),
      .DATA_W(DATA_W),
      .BYTE_W(BYTE_W)
  ) u_behav (
      .clk    (clk),
      .wr_en  (wr_en),
      .wr_addr(wr_addr),
      .wr_data(wr_data),
      .wr_be  (wr_be),
      .rd_en  (rd_en),
      .rd_addr(rd_addr),
      .rd_data(behav_rd_data)
  );

  sl_ram_1r1w #(
      .DEPTH (DEPTH),
      .ADDR_W(ADDR_W),
      .DATA_W(DATA_W),
      .BYTE_W(BYTE_W)
  ) u_macro (
      .clk    (clk),
      .wr_en  (wr_en),
      .wr_addr(wr_addr),
      .wr_data(wr_data),
      .wr_be  (wr_be),
      .rd_en  (rd_en),
      .rd_addr(rd_addr),
      .rd_data(macro_rd_data)
  );

  int collisions;
  int holds;
  int partial_writes;

  function automatic logic [DATA_W-1:0] random_data();
    logic [DATA_W-1:0] value;
    for (int i = 0; i < DATA_W; i += 32) value[i+:32] = $urandom;
    return value;
  endfunction

  function automatic logic [LANES-1:0] random_be();
    logic [LANES-1:0] value;
    int kind = $urandom_range(3, 0);
    for (int i = 0; i < LANES; i++) begin
      case (kind)
        0: value[i] = 1'b1;
        1: value[i] = $urandom_range(7, 0) == 0;
        default: value[i] = $urandom_range(1, 0);
      endcase
    end
    return value;
  endfunction

  // Addresses crowd onto a few words a quarter of the time, to meet reads with writes
  function automatic logic [ADDR_W-1:0] random_addr();
    if ($urandom_range(3, 0) == 0) return ADDR_W'($urandom_range(3, 0));
    return ADDR_W'($urandom_range(DEPTH - 1, 0));
  endfunction

  task automatic idle();
    wr_en   <= 1'b0;
    wr_addr <= '0;
    wr_data <= '0;
    wr_be   <= '0;
    rd_en   <= 1'b0;
    rd_addr <= '0;
  endtask

  // Stimulus: fill every word, then random traffic
  initial begin
    done = 1'b0;
    idle();
    wait (start);
    for (int address = 0; address < DEPTH; address++) begin
      @(posedge clk);
      wr_en   <= 1'b1;
      wr_addr <= ADDR_W'(address);
      wr_data <= random_data();
      wr_be   <= '1;
    end
    @(posedge clk);
    idle();
    @(posedge clk);
    rd_en   <= 1'b1;
    rd_addr <= '0;
    for (int cycle = 0; cycle < cycles; cycle++) begin
      @(posedge clk);
      wr_en   <= $urandom_range(1, 0);
      wr_addr <= random_addr();
      wr_data <= random_data();
      wr_be   <= random_be();
      rd_en   <= $urandom_range(4, 0) != 0;
      rd_addr <= ($urandom_range(4, 0) == 0) ? wr_addr : random_addr();
    end
    @(posedge clk);
    idle();
    repeat (2) @(posedge clk);
    done = 1'b1;
  end

  // Compare the outputs after every edge once the fill is over
  logic              checking;
  logic              last_rd_en;
  logic              last_collision;
  logic [ADDR_W-1:0] last_rd_addr;

  initial begin
    checks = 0;
    errors = 0;
    collisions = 0;
    holds = 0;
    partial_writes = 0;
    checking = 1'b0;
    last_rd_en = 1'b0;
    last_collision = 1'b0;
    last_rd_addr = '0;
  end

  always @(posedge clk) begin
    if (rd_en && !checking && start && !wr_en) checking <= 1'b1;
    last_rd_en <= rd_en;
    last_rd_addr <= rd_addr;
    last_collision <= rd_en && wr_en && rd_addr == wr_addr && wr_be != '0;
    if (wr_en && wr_be != '0 && wr_be != '1) partial_writes++;
  end

  always @(negedge clk) begin
    if (checking && !done) begin
      checks++;
      if (last_rd_en) begin
        if (last_collision) collisions++;
      end else begin
        holds++;
      end
      if (macro_rd_data !== behav_rd_data || $isunknown(behav_rd_data)) begin
        errors++;
        if (errors <= MAX_ERRORS_SHOWN) begin
          $display("%0t: %0dx%0d read of word %0d (read %0b): macros %h, behavioural %h", $time,
                   DEPTH, DATA_W, last_rd_addr, last_rd_en, macro_rd_data, behav_rd_data);
        end
      end
    end
  end

  final begin
    $display(
        "%0dx%0d: %0d compares, %0d reads meeting a write, %0d held outputs, %0d partial writes",
        DEPTH, DATA_W, checks, collisions, holds, partial_writes);
  end

endmodule
