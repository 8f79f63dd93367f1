rtl/out/epc_out_framer.v
