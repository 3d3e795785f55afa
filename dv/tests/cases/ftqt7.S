/* ============================================================================
 * ftqt7.S
 * Loop ending at parcel 14 before a straddling mul, head at parcel 7
 * ============================================================================ */

#include "ftqtail.h"

  ftq_tail 7
