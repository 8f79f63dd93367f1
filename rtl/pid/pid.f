rtl/pid/epc_maxfind.v
rtl/pid/epc_pid.v
