+incdir+rtl/include
rtl/host/cln_rdma_arb.v
rtl/host/cln_rdma_issue.v
rtl/host/cln_rdma_seq.v
rtl/host/cln_rdma_pack.v
rtl/host/cln_rdma.v
