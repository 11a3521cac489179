#define SHARED
#include "tpf_sequences.S"
