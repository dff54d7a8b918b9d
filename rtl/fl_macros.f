macros/fl_macro_ram.v
macros/fl_macro_regfile.v
macros/fakeram7_64x256.v
macros/fakeram7_128x64.v
macros/fakeram7_256x256.v
macros/fakeregfile_32x46.v
macros/fakeregfile_64x64.v
macros/fakeregfile_128x64.v
macros/DFFASRHQNx1_ASAP7_75t_R.v
