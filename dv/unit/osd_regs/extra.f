dv/unit/osd_regs/osd_regs_dpi.c
