/* Assertion failure count for the testbench */

#include <stddef.h>

#ifdef __cplusplus
extern "C" {
#endif

/* The few VPI types and numbers needed, as IEEE 1800 defines them */
typedef void *gob_vpi_handle;

typedef struct gob_vpi_cb_data {
  int            reason;
  int            (*routine)(struct gob_vpi_cb_data *data);
  gob_vpi_handle object;
  void          *time;
  void          *value;
  int            index;
  char          *user;
} gob_vpi_cb_data;

#define GOB_VPI_TYPE             1
#define GOB_VPI_ASSERT           686
#define GOB_VPI_ASSUME           687
#define GOB_VPI_IMMEDIATE_ASSERT 665
#define GOB_VPI_IMMEDIATE_ASSUME 694
#define GOB_VPI_ASSERTION        744
#define GOB_CB_ERROR             13

/* Declared weak, so that a simulator without VPI still links the testbench */
extern gob_vpi_handle vpi_iterate(int type, gob_vpi_handle reference) __attribute__((weak));
extern gob_vpi_handle vpi_scan(gob_vpi_handle iterator) __attribute__((weak));
extern int vpi_get(int property, gob_vpi_handle object) __attribute__((weak));
extern gob_vpi_handle vpi_register_cb(gob_vpi_cb_data *data) __attribute__((weak));

static int gob_watching;
static int gob_errors;

/* Every error report of the run: a failed assertion, or $error in an action block */
static int gob_on_error(gob_vpi_cb_data *data) {
  (void)data;
  gob_errors++;
  return 0;
}

/* Asserts and assumes of the design; -1 when the simulator cannot list them */
int gob_assert_count(void) {
  gob_vpi_handle iterator;
  gob_vpi_handle assertion;
  int            type;
  int            count = 0;
  if (!vpi_iterate || !vpi_scan || !vpi_get) return -1;
  iterator = vpi_iterate(GOB_VPI_ASSERTION, NULL);
  if (!iterator) return 0;
  while ((assertion = vpi_scan(iterator)) != NULL) {
    type = vpi_get(GOB_VPI_TYPE, assertion);
    if (type == GOB_VPI_ASSERT || type == GOB_VPI_ASSUME || type == GOB_VPI_IMMEDIATE_ASSERT ||
        type == GOB_VPI_IMMEDIATE_ASSUME)
      count++;
  }
  return count;
}

/* Count error reports from now on; 0 when the simulator gives no error callback.
   A failure callback on each assertion would name it, but it ran the random test nine times
   slower than this single callback, so the simulator's own message names the assertion. */
int gob_assert_watch(void) {
  gob_vpi_cb_data data = {GOB_CB_ERROR, gob_on_error, NULL, NULL, NULL, 0, NULL};
  if (gob_watching) return 1;
  if (!vpi_register_cb) return 0;
  gob_watching = vpi_register_cb(&data) != NULL;
  return gob_watching;
}

int gob_assert_failures(void) {
  return gob_errors;
}

#ifdef __cplusplus
}
#endif
