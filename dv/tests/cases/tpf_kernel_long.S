#define PASSES 8
#include "tpf_kernel.S"
