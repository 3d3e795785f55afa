/* ============================================================================
 * ftqt6.S
 * Loop ending at parcel 14 before a straddling mul, head at parcel 6
 * ============================================================================ */

#include "ftqtail.h"

  ftq_tail 6
