// Random reads and memory timing for dma_read_check in the simulator
module dma_read_tb #(
    parameter CYCLES = 20000
);

  `include "vdl_params.vh"

  localparam CLIENTS = 4;
  localparam REACH_W = 22;

  logic clk;
  logic rst_n;
  logic ar_ready;
  logic r_valid;
  logic [VDL_AXI_ID_W-1:0] r_id;
  logic [1:0] r_resp;
  logic [CLIENTS-1:0] req_valid;
  logic [CLIENTS*REACH_W-1:0] req_addr;
  logic [CLIENTS*VDL_DMA_LEN_W-1:0] req_len;
  logic [CLIENTS*VDL_TAG_W-1:0] req_tag;
  logic [CLIENTS-1:0] rd_ready;
  logic err_ready;
  logic [1:0] track_client;
  logic [2:0] track_request;

  dma_read_check u_check (
      .clk          (clk),
      .rst_n        (rst_n),
      .ar_ready     (ar_ready),
      .r_valid      (r_valid),
      .r_id         (r_id),
      .r_resp       (r_resp),
      .req_valid    (req_valid),
      .req_addr     (req_addr),
      .req_len      (req_len),
      .req_tag      (req_tag),
      .rd_ready     (rd_ready),
      .err_ready    (err_ready),
      .track_client (track_client),
      .track_request(track_request)
  );

  initial clk = 1'b0;

  always #5 clk = !clk;

  // The memory answers any ARID with beats due, so data of different ARIDs interleave.
  initial begin
    int due[$];
    int sent[CLIENTS];

    rst_n         = 1'b0;
    ar_ready      = 1'b0;
    r_valid       = 1'b0;
    r_id          = '0;
    r_resp        = '0;
    req_valid     = '0;
    rd_ready      = '0;
    err_ready     = 1'b1;
    track_client  = 2'($urandom);
    track_request = 3'($urandom);
    sent          = '{default: 0};
    repeat (3) @(posedge clk);
    rst_n <= 1'b1;

    for (int cycle = 0; cycle < CYCLES; cycle++) begin
      @(negedge clk);
      for (int client = 0; client < CLIENTS; client++) begin
        if (req_valid[client] && u_check.req_ready[client]) sent[client]++;
        if (!req_valid[client] || u_check.req_ready[client]) begin
          req_valid[client] = $urandom_range(2) == 0;
          req_addr[client*REACH_W+:REACH_W] = $urandom_range(1) ?
              REACH_W'($urandom) : REACH_W'(4096 * $urandom_range(8) - $urandom_range(100));
          req_len[client*VDL_DMA_LEN_W+:VDL_DMA_LEN_W] = VDL_DMA_LEN_W'($urandom_range(256, 1));
          req_tag[client*VDL_TAG_W+:VDL_TAG_W] = VDL_TAG_W'($urandom);
          // By-tag clients read within one line and tag each request with its number.
          if (u_check.BY_TAG[client]) begin
            req_len[client*VDL_DMA_LEN_W+:VDL_DMA_LEN_W] = VDL_DMA_LEN_W'(
                $urandom_range(64 - req_addr[client*REACH_W+:6], 1));
            req_tag[client*VDL_TAG_W+:VDL_TAG_W] = VDL_TAG_W'(sent[client] < 31 ? sent[client] : 31);
          end
        end
        rd_ready[client] = $urandom_range(3) != 0;
      end
      ar_ready  = $urandom_range(1);
      err_ready = $urandom_range(3) != 0;

      due.delete();
      for (int id = 0; id < u_check.IDS; id++) if (u_check.id_left[id] != 0) due.push_back(id);
      r_valid = due.size() != 0 && $urandom_range(2) != 0;
      r_id    = r_valid ? VDL_AXI_ID_W'(due[$urandom_range(due.size() - 1)]) : '0;
      r_resp  = $urandom_range(49) == 0 ? 2'b10 : 2'b00;
    end

    $display("dma_read_tb: %0d cycles, client %0d request %0d %s", CYCLES, track_client,
             track_request, u_check.returned > 5'(track_request) ? "returned" : "not returned");
    $finish;
  end

endmodule
