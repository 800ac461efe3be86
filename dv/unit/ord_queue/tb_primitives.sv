// Self-checking testbench of the RAM wrapper and the flop FIFO
module tb_primitives;

  localparam int unsigned RAM_WIDTH = 300;
  localparam int unsigned RAM_DEPTH = 700;
  localparam int unsigned FIFO_DEPTH = 5;
  localparam int unsigned CYCLES = 20000;

  logic                 clk;
  logic                 rst_n;
  logic                 ram_en;
  logic                 ram_we;
  logic [          9:0] ram_addr;
  logic [RAM_WIDTH-1:0] ram_wdata;
  logic [RAM_WIDTH-1:0] ram_rdata;
  logic [RAM_WIDTH-1:0] ram_model    [RAM_DEPTH];
  logic [RAM_WIDTH-1:0] ram_expected;
  logic                 ram_check;

  logic                 fifo_push;
  logic                 fifo_pop;
  logic [          7:0] fifo_wdata;
  logic [          7:0] fifo_rdata;
  logic                 fifo_full;
  logic                 fifo_empty;
  logic [          2:0] fifo_count;
  logic [          7:0] fifo_model   [        $];

  int                   errors;

  // Macro-tiled RAM: 300 x 700 spans two macro columns and several rows
  edy_ram_sp #(
      .WIDTH(RAM_WIDTH),
      .DEPTH(RAM_DEPTH)
  ) u_ram (
      .clk(clk),
      .ram_en(ram_en),
      .ram_we(ram_we),
      .ram_addr(ram_addr),
      .ram_wdata(ram_wdata),
      .ram_rdata(ram_rdata)
  );

  edy_fifo #(
      .WIDTH(8),
      .DEPTH(FIFO_DEPTH)
  ) u_fifo (
      .clk(clk),
      .rst_n(rst_n),
      .fifo_push(fifo_push),
      .fifo_wdata(fifo_wdata),
      .fifo_pop(fifo_pop),
      .fifo_full(fifo_full),
      .fifo_empty(fifo_empty),
      .fifo_rdata(fifo_rdata),
      .fifo_count(fifo_count)
  );

  initial begin
    clk = 1'b0;
    forever #1 clk = !clk;
  end

  initial begin
    errors = 0;
    rst_n = 1'b0;
    ram_en = 1'b0;
    ram_we = 1'b0;
    ram_addr = '0;
    ram_wdata = '0;
    ram_check = 1'b0;
    fifo_push = 1'b0;
    fifo_pop = 1'b0;
    fifo_wdata = '0;
    repeat (3) @(posedge clk);
    rst_n = 1'b1;

    // Fill so that every read has a known word
    for (int a = 0; a < RAM_DEPTH; a++) begin
      @(negedge clk);
      ram_en = 1'b1;
      ram_we = 1'b1;
      ram_addr = 10'(a);
      ram_wdata = '0;
      ram_model[a] = '0;
    end

    // Random accesses against the model array and queue
    for (int n = 0; n < CYCLES; n++) begin
      @(negedge clk);
      if (ram_check && ram_rdata !== ram_expected) begin
        errors++;
        $display("RAM read %0d differs", n);
      end
      ram_en   = ($urandom_range(3) != 0);
      ram_we   = $urandom_range(1);
      ram_addr = 10'($urandom_range(RAM_DEPTH - 1));
      for (int k = 0; k < RAM_WIDTH; k += 32) begin
        ram_wdata[k+:32] = $urandom;
      end
      ram_check = ram_en && !ram_we;
      ram_expected = ram_model[ram_addr];
      if (ram_en && ram_we) begin
        ram_model[ram_addr] = ram_wdata;
      end

      if (fifo_push) begin
        fifo_model.push_back(fifo_wdata);
      end
      if (fifo_pop) begin
        void'(fifo_model.pop_front());
      end
      if (!fifo_empty && fifo_rdata !== fifo_model[0]) begin
        errors++;
        $display("FIFO head %0d differs", n);
      end
      if (fifo_count != 3'(fifo_model.size())) begin
        errors++;
        $display("FIFO count %0d differs", n);
      end
      fifo_push  = !fifo_full && $urandom_range(1);
      fifo_pop   = !fifo_empty && $urandom_range(1);
      fifo_wdata = 8'($urandom);
    end

    if (errors != 0) begin
      $fatal(1, "%0d errors", errors);
    end
    $display("primitives passed");
    $finish;
  end

endmodule
