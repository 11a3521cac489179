#define LONG
#include "tpf_sequences.S"
