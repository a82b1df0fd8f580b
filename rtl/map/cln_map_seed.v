module cln_map_seed (
    input  wire         clk,
    input  wire         rst_n,
    input  wire         map_seed_start_valid,
    output wire         seed_start_ready,
    input  wire [ 63:0] map_seed_addr,
    input  wire [ 15:0] map_seed_len,
    input  wire         map_seed_enc,
    input  wire [  1:0] map_seed_off,
    input  wire [  4:0] map_seed_k,
    input  wire [  5:0] map_seed_w,
    input  wire         map_seed_cancel,
    output wire         seed_rdma_req_valid,
    input  wire         rdma_req_ready,
    output wire [ 63:0] seed_rdma_req_addr,
    output wire [ 19:0] seed_rdma_req_len,
    input  wire         rdma_rsp_valid,
    output wire         seed_rdma_rsp_ready,
    input  wire [255:0] rdma_rsp_data,
    /* verilator lint_off UNUSEDSIGNAL */
    // the symbol count ends the read, so the bytes of its last beat are not needed
    input  wire [  5:0] rdma_rsp_bytes,
    /* verilator lint_on UNUSEDSIGNAL */
    input  wire         rdma_rsp_last,
    input  wire         rdma_rsp_error,
    output wire         seed_min_valid,
    input  wire         look_min_ready,
    output wire [ 55:0] seed_min_hash,
    output wire [ 15:0] seed_min_pos,
    output wire         seed_min_strand,
    output wire         seed_min_end,
    output wire         seed_min_error,
    output wire [ 15:0] seed_min_count
);

  wire        seed_start = map_seed_start_valid && seed_start_ready;
  wire        seed_stop_q;
  wire        seed_error_q;
  wire        dec_valid;
  wire        dec_end;
  wire [ 2:0] dec_sym;
  wire        hash_valid;
  wire        hash_end;
  wire        hash_kmer;
  wire        hash_full;
  wire [ 4:0] hash_span;
  wire [55:0] hash_value;
  wire        hash_strand;
  wire        pick_valid;
  wire        out_push;
  wire        out_pop;
  wire        out_end_pop;

  cln_map_seed_fetch u_fetch (
      .clk                 (clk),
      .rst_n               (rst_n),
      .map_seed_start_valid(map_seed_start_valid),
      .seed_start_ready    (seed_start_ready),
      .map_seed_addr       (map_seed_addr),
      .map_seed_len        (map_seed_len),
      .map_seed_enc        (map_seed_enc),
      .map_seed_off        (map_seed_off),
      .map_seed_cancel     (map_seed_cancel),
      .seed_rdma_req_valid (seed_rdma_req_valid),
      .rdma_req_ready      (rdma_req_ready),
      .seed_rdma_req_addr  (seed_rdma_req_addr),
      .seed_rdma_req_len   (seed_rdma_req_len),
      .rdma_rsp_valid      (rdma_rsp_valid),
      .seed_rdma_rsp_ready (seed_rdma_rsp_ready),
      .rdma_rsp_data       (rdma_rsp_data),
      .rdma_rsp_last       (rdma_rsp_last),
      .rdma_rsp_error      (rdma_rsp_error),
      .seed_stop_q         (seed_stop_q),
      .seed_error_q        (seed_error_q),
      .dec_valid_q         (dec_valid),
      .dec_end_q           (dec_end),
      .dec_sym_q           (dec_sym),
      .pick_valid          (pick_valid),
      .out_push            (out_push),
      .out_pop             (out_pop),
      .out_end_pop         (out_end_pop)
  );

  cln_map_seed_hash u_hash (
      .clk        (clk),
      .rst_n      (rst_n),
      .seed_start (seed_start),
      .map_seed_k (map_seed_k),
      .map_seed_w (map_seed_w),
      .dec_valid  (dec_valid),
      .dec_end    (dec_end),
      .dec_sym    (dec_sym),
      .hash_valid (hash_valid),
      .hash_end   (hash_end),
      .hash_kmer  (hash_kmer),
      .hash_full  (hash_full),
      .hash_span  (hash_span),
      .hash_value (hash_value),
      .hash_strand(hash_strand)
  );

  cln_map_seed_window u_window (
      .clk            (clk),
      .rst_n          (rst_n),
      .seed_start     (seed_start),
      .seed_stop_q    (seed_stop_q),
      .seed_error_q   (seed_error_q),
      .hash_valid     (hash_valid),
      .hash_end       (hash_end),
      .hash_kmer      (hash_kmer),
      .hash_full      (hash_full),
      .hash_span      (hash_span),
      .hash_value     (hash_value),
      .hash_strand    (hash_strand),
      .pick_valid     (pick_valid),
      .out_push       (out_push),
      .out_pop        (out_pop),
      .out_end_pop    (out_end_pop),
      .seed_min_valid (seed_min_valid),
      .look_min_ready (look_min_ready),
      .seed_min_hash  (seed_min_hash),
      .seed_min_pos   (seed_min_pos),
      .seed_min_strand(seed_min_strand),
      .seed_min_end   (seed_min_end),
      .seed_min_error (seed_min_error),
      .seed_min_count (seed_min_count)
  );

endmodule
