/* the data test shares the binary32 reference of the accumulate lane test */
#include "../fpadd/fp32_ref.c"
