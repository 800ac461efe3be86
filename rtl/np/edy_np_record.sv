// Record RAM of the tracker: the requester fields of every tag in two one-port banks.
// Bank h holds the tags whose lowest bit is h. A record is written the cycle after its
// piece issues, and a bank then serves one read per cycle, the abort lane of its tags
// before the service. A read returns its data in the next cycle, and a stage takes a tag
// only in a cycle its read is granted.
module edy_np_record
  import edy_pkg::*;
  import edy_np_pkg::*;
#(
    parameter  int unsigned N_TAG     = N_TAG_DEF,
    localparam int unsigned TAG_IDX_W = $clog2(N_TAG)
) (
    input logic clk,
    input logic rst_n,

    // New piece
    input logic                      split_issue,
    input logic      [TAG_IDX_W-1:0] split_tag,
    input np_reply_t                 split_reply,

    // Abort lane h reads bank h only
    input  logic [1:0]                abt_read,
    input  logic [1:0][TAG_IDX_W-2:0] abt_read_index,
    output logic [1:0]                abt_grant,

    input  logic                 svc_read,
    input  logic [TAG_IDX_W-1:0] svc_read_tag,
    output logic                 svc_grant,

    output np_reply_t [1:0] bank_rdata
);

  localparam int unsigned BANK_DEPTH = N_TAG / 2;
  localparam int unsigned BANK_ADDR_W = TAG_IDX_W - 1;

  // Write register
  logic                      write_valid_q;
  logic      [TAG_IDX_W-1:0] write_tag_q;
  np_reply_t                 write_reply_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      write_valid_q <= 1'b0;
      write_tag_q   <= '0;
    end else begin
      write_valid_q <= split_issue;
      if (split_issue) begin
        write_tag_q <= split_tag;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (split_issue) begin
      write_reply_q <= split_reply;
    end
  end

  // Bank access: write, then abort lane, then service
  logic [1:0] bank_write;
  logic [1:0] svc_bank_grant;

  for (genvar h = 0; h < 2; h++) begin : g_bank
    logic [BANK_ADDR_W-1:0] address;

    assign bank_write[h] = write_valid_q && (write_tag_q[0] == 1'(h));
    assign abt_grant[h] = abt_read[h] && !bank_write[h];
    assign svc_bank_grant[h] = svc_read && (svc_read_tag[0] == 1'(h)) && !bank_write[h] &&
                               !abt_read[h];

    always_comb begin
      if (bank_write[h]) begin
        address = write_tag_q[TAG_IDX_W-1:1];
      end else if (abt_read[h]) begin
        address = abt_read_index[h];
      end else begin
        address = svc_read_tag[TAG_IDX_W-1:1];
      end
    end

    edy_ram_sp #(
        .WIDTH($bits(np_reply_t)),
        .DEPTH(BANK_DEPTH)
    ) u_bank (
        .clk      (clk),
        .ram_en   (bank_write[h] || abt_grant[h] || svc_bank_grant[h]),
        .ram_we   (bank_write[h]),
        .ram_addr (address),
        .ram_wdata(write_reply_q),
        .ram_rdata(bank_rdata[h])
    );
  end

  assign svc_grant = |svc_bank_grant;

endmodule
