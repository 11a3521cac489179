# the jumps of full_refetch through t0, which predicts them as returns
#define FAR_REG t0
#include "full_refetch.S"
