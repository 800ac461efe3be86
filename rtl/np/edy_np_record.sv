// Record RAM of the tracker: the requester fields of every tag in two one-port banks.
// Bank h holds the tags whose lowest bit is h, and it serves one access per cycle: the
// abort lane of its tags reads before the service, and a new record waits a cycle for
// both. A read returns its data in the next cycle, and a stage takes a tag only in a
// cycle its read is granted.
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

  // A record is written from a register the cycle after its piece issues, unless a read
  // wants its bank then. It moves to the retry register instead and is written in the next
  // cycle ahead of any read. No stage can take a tag before the third cycle after its
  // issue, so both writes are in time.
  logic                      write_valid_q;
  logic      [TAG_IDX_W-1:0] write_tag_q;
  np_reply_t                 write_reply_q;
  logic                      retry_valid_q;
  logic      [TAG_IDX_W-1:0] retry_tag_q;
  np_reply_t                 retry_reply_q;
  logic      [          1:0] write_go;
  logic      [          1:0] retry_go;
  logic                      write_stall;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      write_valid_q <= 1'b0;
      write_tag_q   <= '0;
      retry_valid_q <= 1'b0;
      retry_tag_q   <= '0;
    end else begin
      write_valid_q <= split_issue;
      retry_valid_q <= write_stall;
      if (split_issue) begin
        write_tag_q <= split_tag;
      end
      if (write_stall) begin
        retry_tag_q <= write_tag_q;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (split_issue) begin
      write_reply_q <= split_reply;
    end
    if (write_stall) begin
      retry_reply_q <= write_reply_q;
    end
  end

  // Bank access: retried write, abort lane, service, then new write
  logic [1:0] svc_wants;
  logic [1:0] svc_bank_grant;
  logic [1:0] bank_write;

  for (genvar h = 0; h < 2; h++) begin : g_bank
    logic [BANK_ADDR_W-1:0] address;

    assign svc_wants[h] = svc_read && (svc_read_tag[0] == 1'(h));
    assign retry_go[h] = retry_valid_q && (retry_tag_q[0] == 1'(h));
    assign abt_grant[h] = abt_read[h] && !retry_go[h];
    assign svc_bank_grant[h] = svc_wants[h] && !retry_go[h] && !abt_read[h];
    assign write_go[h] = write_valid_q && (write_tag_q[0] == 1'(h)) && !retry_go[h] &&
                         !abt_read[h] && !svc_wants[h];
    assign bank_write[h] = retry_go[h] || write_go[h];

    always_comb begin
      if (retry_go[h]) begin
        address = retry_tag_q[TAG_IDX_W-1:1];
      end else if (write_go[h]) begin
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
        .ram_wdata(retry_go[h] ? retry_reply_q : write_reply_q),
        .ram_rdata(bank_rdata[h])
    );
  end

  assign write_stall = write_valid_q && (write_go == '0);
  assign svc_grant   = |svc_bank_grant;

endmodule
