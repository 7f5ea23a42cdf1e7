// no slang warning is waived
