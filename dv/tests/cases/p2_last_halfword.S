#define LAST_HALFWORD
#include "p2_first_line.S"
