/* Reference model and pcap writer, built with the port testbench */
#include "../../model/mts_merge.c"
#include "../../top/mts_tb_pcap.c"
