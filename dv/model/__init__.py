from .crl_model import (FULL_STRB, LINE_BYTES, ZERO_LINE, Outcome, RegisterError, SliceModel, User,
                        line_of, make_user)
