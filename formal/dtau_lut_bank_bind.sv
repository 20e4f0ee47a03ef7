// Reduced build only: two replicas per bank.
bind dtau_lut dtau_lut_bank_props u_bank_props (
    .ram_req({
      gen_bank[1].gen_replica[1].ram_req,
      gen_bank[1].gen_replica[0].ram_req,
      gen_bank[0].gen_replica[1].ram_req,
      gen_bank[0].gen_replica[0].ram_req
    }),
    .ram_we({
      gen_bank[1].gen_replica[1].ram_we,
      gen_bank[1].gen_replica[0].ram_we,
      gen_bank[0].gen_replica[1].ram_we,
      gen_bank[0].gen_replica[0].ram_we
    }),
    .ram_addr({
      gen_bank[1].gen_replica[1].ram_addr,
      gen_bank[1].gen_replica[0].ram_addr,
      gen_bank[0].gen_replica[1].ram_addr,
      gen_bank[0].gen_replica[0].ram_addr
    }),
    .ram_wdata({
      gen_bank[1].gen_replica[1].ram_wdata,
      gen_bank[1].gen_replica[0].ram_wdata,
      gen_bank[0].gen_replica[1].ram_wdata,
      gen_bank[0].gen_replica[0].ram_wdata
    }),
    .win_write(win_req_i.write),
    .win_addr(win_req_i.addr[AddrBits-1:0]),
    .*
);

bind dtau_lut dtau_formal_reset u_reset (.*);
