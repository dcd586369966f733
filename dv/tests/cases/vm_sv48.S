#define VM_LEVELS 4
#include "vm_common.S"
