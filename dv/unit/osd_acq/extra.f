-Idv/unit/osd_acq
