# read after the Verilator makefile of each coverage build
OPT_FAST = -O1

# a testbench module holds every task inlined into one initial block of many megabytes, which -O1 takes many minutes over
# the precompiled header is left out there because it was built at -O1
$(VM_PREFIX)_tb_%.o: OPT_FAST = -O0
$(VM_PREFIX)_tb_%.o: VK_PCH_I_FAST =
