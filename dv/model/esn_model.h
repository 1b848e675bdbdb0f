/* Espanola-SNN reference model, scenario generator and test memory */
#ifndef ESN_MODEL_H
#define ESN_MODEL_H

#include <stddef.h>
#include <stdint.h>

#ifdef __cplusplus
extern "C" {
#endif

/* Sparse memory image */

typedef struct esn_image esn_image;

#define ESN_PAGE_BITS 12u
#define ESN_PAGE_BYTES (1u << ESN_PAGE_BITS)
#define ESN_PAGE_COUNT (1u << (32u - ESN_PAGE_BITS))

esn_image *esn_image_new(void);
esn_image *esn_image_copy(const esn_image *image);
void esn_image_free(esn_image *image);
uint8_t esn_image_fill(uint32_t addr);
uint8_t esn_image_read8(const esn_image *image, uint32_t addr);
void esn_image_write8(esn_image *image, uint32_t addr, uint8_t value);
uint32_t esn_image_read32(const esn_image *image, uint32_t addr);
void esn_image_write32(esn_image *image, uint32_t addr, uint32_t value);
void esn_image_read(const esn_image *image, uint32_t addr, void *data, uint32_t bytes);
void esn_image_write(esn_image *image, uint32_t addr, const void *data, uint32_t bytes);
const uint8_t *esn_image_page(const esn_image *image, uint32_t page_index);
int esn_image_save(const esn_image *image, uint32_t chain_base, const char *path);
esn_image *esn_image_load(const char *path, uint32_t *chain_base);

/* Descriptor */

enum {
  ESN_ERR_NONE = 0,
  ESN_ERR_DESC_RANGE = 1,
  ESN_ERR_DESC_SHAPE = 2,
  ESN_ERR_DESC_ALIGN = 3,
  ESN_ERR_MASK_TABLE = 4,
  ESN_ERR_AXI_READ = 5,
  ESN_ERR_AXI_WRITE = 6,
  ESN_ERR_ABORTED = 7
};

typedef struct {
  uint32_t in_height;
  uint32_t in_width;
  uint32_t in_channels;
  uint32_t out_channels;
  uint32_t kernel;
  uint32_t stride;
  uint32_t pad;
  uint32_t timesteps;
  uint32_t in_code_width;
  uint32_t out_code_width;
  uint32_t leak;
  uint32_t threshold;
  uint32_t reset_subtract;
  uint32_t write_membranes;
  uint32_t classifier;
  uint32_t last;
  uint32_t in_base;
  uint32_t in_t_stride;
  uint32_t in_ib_stride;
  uint32_t out_base;
  uint32_t out_t_stride;
  uint32_t out_ob_stride;
  uint32_t weight_base;
  uint32_t mask_base;
  uint32_t mask_ob_stride;
  uint32_t rowptr_base;
  uint32_t membrane_base;
  uint32_t membrane_ob_stride;
  uint32_t count_base;
  uint32_t next;
} esn_descriptor;

#define ESN_DESC_WORDS 32u
#define ESN_DESC_BYTES 128u
#define ESN_WEIGHT_BLOCK_BYTES 144u

void esn_descriptor_unpack(const uint32_t *words, esn_descriptor *desc);
void esn_descriptor_pack(const esn_descriptor *desc, uint32_t *words);
int esn_descriptor_check(const esn_descriptor *desc);
uint32_t esn_out_size(uint32_t in_size, uint32_t kernel, uint32_t stride, uint32_t pad);
uint32_t esn_packet_bound(uint32_t width, uint32_t code_width);
uint32_t esn_packet_beats(uint32_t codewords, uint32_t code_width);

/* Gap code and neuron, shared with the unit test */

uint32_t esn_encode_channel(const uint32_t *columns, uint32_t spikes, uint32_t code_width,
                            uint32_t *codewords, uint32_t capacity);
int esn_decode_channel(const uint32_t *codewords, uint32_t count, uint32_t code_width,
                       uint32_t width, uint64_t *row_bits);
void esn_put_bits(uint8_t *data, uint32_t bit, uint32_t width, uint32_t value);
uint32_t esn_get_bits(const uint8_t *data, uint32_t bit, uint32_t width);
int32_t esn_lif_step(int32_t v0, int32_t current, uint32_t leak, int32_t threshold,
                     int reset_subtract, int *spike);
int32_t esn_sat(int64_t value, uint32_t bits);

/* Saturations of one neuron update, bit k for kind k. The last kind is a clamped current whose
   clamp changes the membrane, which needs a membrane of the opposite sign. */
enum {
  ESN_SAT_CURRENT_HIGH,
  ESN_SAT_CURRENT_LOW,
  ESN_SAT_MEMBRANE_HIGH,
  ESN_SAT_MEMBRANE_LOW,
  ESN_SAT_CURRENT_DECIDES,
  ESN_SAT_KINDS
};

uint32_t esn_lif_saturation(int32_t v0, int32_t current, uint32_t leak);

/* Spike region writer, shared by the layer outputs and the event binner. row_bits returns the
   128 column bits of one channel row. */
typedef const uint64_t *(*esn_row_bits)(void *context, uint32_t row, uint32_t channel);
uint32_t esn_write_region(esn_image *image, uint32_t region, uint32_t height, uint32_t width,
                          uint32_t code_width, esn_row_bits row_bits, void *context);

/* Areas of memory, for comparison and for naming a byte in reports */

enum {
  ESN_AREA_DESCRIPTOR,
  ESN_AREA_INPUT,
  ESN_AREA_WEIGHT,
  ESN_AREA_MASK,
  ESN_AREA_ROWPTR,
  ESN_AREA_OUTPUT,
  ESN_AREA_MEMBRANE,
  ESN_AREA_COUNT,
  ESN_AREA_GUARD
};

typedef struct {
  int kind;
  int layer;
  int t;
  int block;
  uint32_t base;
  uint32_t bytes;
  uint32_t rows; /* output rows, first ordinal of membranes, guarded kind of guard bands */
  int undefined;
} esn_area;

typedef struct {
  esn_area *items;
  size_t count;
  size_t capacity;
} esn_area_list;

void esn_area_add(esn_area_list *list, int kind, int layer, int t, int block, uint32_t base,
                  uint32_t bytes, uint32_t rows);
const esn_area *esn_area_find(const esn_area_list *list, uint32_t addr);
void esn_area_clear(esn_area_list *list);
void esn_area_describe(const esn_area *area, const esn_image *expected, uint32_t addr,
                       char *text, size_t size);

/* Reference model */

enum {
  ESN_ACCESS_DESC,
  ESN_ACCESS_INPUT,
  ESN_ACCESS_ROWPTR,
  ESN_ACCESS_MASK,
  ESN_ACCESS_WEIGHT,
  ESN_ACCESS_OUTPUT,
  ESN_ACCESS_MEMBRANE,
  ESN_ACCESS_COUNT,
  ESN_ACCESS_KINDS
};

#define ESN_LAYER_LOG 64u

typedef void (*esn_access_hook)(void *context, int layer, int kind, uint32_t addr, int is_write);

typedef struct {
  int active;
  uint32_t addr;
  int is_write;
  uint32_t resp;
} esn_fault;

typedef struct {
  const esn_fault *fault;
  esn_access_hook hook;
  void *hook_context;
  uint32_t max_layers;
} esn_model_options;

typedef struct {
  uint32_t err_code;
  uint32_t err_addr;
  uint32_t malformed_rows;
  uint32_t layers_done;
  uint64_t events;
  uint64_t adds;
  int stream_err;
  int stopped_layer;
  int known_err_addr;
  int known_malformed;
  int known_stream;
  int known_events;
  int known_adds;
  uint32_t fault_beat;
  int runaway;
  esn_area_list written;

  /* Activity of the first layers, for the test logs */
  uint64_t layer_events[ESN_LAYER_LOG];
  uint64_t layer_adds[ESN_LAYER_LOG];
  uint64_t layer_spikes[ESN_LAYER_LOG];

  /* Neuron updates of the chain that saturated, by kind */
  uint64_t saturated[ESN_SAT_KINDS];
} esn_model_result;

int esn_model_run(esn_image *image, uint32_t chain_base, const esn_model_options *options,
                  esn_model_result *result);
void esn_model_result_free(esn_model_result *result);
const char *esn_access_name(int kind);

/* Scenario generator */

typedef struct {
  int active;
  int is_write;
  int kind;
  int drawn;
  uint32_t index;
  int layer;
  uint32_t resp;
} esn_fault_request;

/* Gap-code features of the layer 0 input, counted over channel rows */
typedef struct {
  uint32_t spikes;
  uint32_t rows_ext_to_last;
  uint32_t rows_ext_past_end;
  uint32_t rows_ext_over_width;
} esn_stream_stats;

typedef struct {
  uint32_t chain_base;
  uint32_t layers;
  esn_fault_request fault;
  esn_fault_request held;
  esn_area_list areas;
  esn_stream_stats input;
} esn_scenario;

int esn_scenario_generate(const char *spec, uint32_t seed, esn_image *image,
                          esn_scenario *scenario);
void esn_scenario_free(esn_scenario *scenario);

/* Testbench state behind the DPI functions, shared with the esn_sensor functions */

esn_image *esn_dpi_live_image(void);
const esn_scenario *esn_dpi_scenario(void);
void esn_dpi_set_fault(uint32_t addr, int is_write, uint32_t resp);
uint32_t esn_expect_result_reg(const esn_model_result *result, uint32_t chain_base, uint32_t offset,
                               int *known);

/* Structures a chain must read (esn_reads.c). The last five are DPI-C functions of both
   testbenches. */

void esn_reads_clear(void);
void esn_reads_plan_chain(const esn_image *image, uint32_t chain_base, int counts);
void esn_reads_begin(unsigned int chain_base);
int esn_reads_note(unsigned int addr, unsigned int beats);
void esn_reads_freeze(void);
int esn_reads_check(unsigned int layers_done, unsigned int err_code, int counts_sent);
void esn_reads_once(unsigned int kinds);

/* Comparison of a written memory against the expectation */

uint32_t esn_compare_images(const esn_image *actual, const esn_image *expected,
                            const esn_image *snapshot, const esn_area_list *written,
                            const esn_area_list *areas, int stop_layer, uint32_t report_limit);

#ifdef __cplusplus
}
#endif

#endif
