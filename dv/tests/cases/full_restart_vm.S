#define FULL_TRANSLATED_ONLY
#include "full_restart.S"
