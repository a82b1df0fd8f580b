bind cln_rdma cln_rdma_checker #(
    .NUM_CLIENTS (NUM_CLIENTS),
    .DEEP_CLIENTS(DEEP_CLIENTS),
    .ID_W        (ID_W),
    .ADDR_W      (ADDR_W),
    .LEN_W       (LEN_W),
    .DATA_W      (DATA_W)
) u_checker (.*);
