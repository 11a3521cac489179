#define FULL_TRANSLATED_ONLY
#include "full_refetch.S"
