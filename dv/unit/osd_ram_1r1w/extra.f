+define+OSD_RAM_MACRO
dv/macro/osd_regfile_model.sv
dv/macro/fakeregfile_32x46.sv
dv/macro/fakeregfile_64x64.sv
dv/macro/fakeregfile_128x64.sv
