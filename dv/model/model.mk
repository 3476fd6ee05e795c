# C reference model: the DPI library and its self-test program

MODEL_DIR := dv/model
MODEL_SRC := $(MODEL_DIR)/kd_model_rs.c $(MODEL_DIR)/kd_model_gcm.c \
             $(MODEL_DIR)/kd_model_line.c $(MODEL_DIR)/kd_model_otn.c \
             $(MODEL_DIR)/kd_model_tcm.c $(MODEL_DIR)/kd_model_kex.c \
             $(MODEL_DIR)/kd_model_kex_dpi.c
MODEL_HDR := $(MODEL_DIR)/kd_model.h $(MODEL_DIR)/kd_model_kex.h
MODEL_CFLAGS := -O2 -fPIC -std=gnu11 -Wall -Wextra -Werror -I$(MODEL_DIR) -I/opt/rtl/include/ieee1800
MODEL_TEST := $(BUILD)/model/kd_model_test

model-lib: $(MODEL_LIB).so

$(MODEL_LIB).so: $(MODEL_SRC) $(MODEL_DIR)/kd_model_dpi.c $(MODEL_DIR)/kd_model_fixed.c $(MODEL_HDR)
	@mkdir -p $(dir $@)
	$(CC) $(MODEL_CFLAGS) -shared -o $@ $(MODEL_SRC) $(MODEL_DIR)/kd_model_dpi.c \
	  $(MODEL_DIR)/kd_model_fixed.c -lcrypto

$(MODEL_TEST): $(MODEL_SRC) $(MODEL_DIR)/kd_model_test.c $(MODEL_HDR)
	@mkdir -p $(dir $@)
	$(CC) $(MODEL_CFLAGS) -o $@ $(MODEL_SRC) $(MODEL_DIR)/kd_model_test.c -lcrypto
