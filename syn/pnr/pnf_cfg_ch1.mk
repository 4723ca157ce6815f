# configuration bank of one channel: its two soft tables of 128 x 32 bits, exactly 4,096 bits
# each, become register-file macros as the larger tables do, and not 8,192 flip-flops
export VERILOG_DEFINES += -D PNF_RAM_MACRO_BITS=4096
