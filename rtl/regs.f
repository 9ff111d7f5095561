+incdir+include
regs/eld_axil_slave.v
regs/eld_regs_port.v
regs/eld_regs.v
